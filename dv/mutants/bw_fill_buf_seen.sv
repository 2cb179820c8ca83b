// Fill buffers as the tag pipeline reads them

module bw_fill_buf_seen
  import bw_pkg::*;
#(
    parameter int unsigned NUM_MSHRS = 48
) (
    input logic clk,
    input logic rst_n,

    input logic alloc,
    input logic [MSHR_W-1:0] alloc_idx,
    input logic merge,
    input logic [MSHR_W-1:0] merge_idx,
    input byte_mask_t merge_mask,
    input line_data_t merge_data,
    input logic merge_complete,
    input logic line_wr,
    input logic [MSHR_W-1:0] line_idx,
    input line_data_t line_data,
    input word_mask_t line_poison,
    input logic [MSHR_W-1:0] rd_idx,

    input logic mem_valid,
    input logic [MSHR_W-1:0] mem_idx,
    input fill_src_e mem_source,
    input byte_mask_t mem_mask,
    input line_data_t mem_data,
    input word_mask_t mem_poison,
    input logic mem_last,
    input count_t mem_now,
    input depth_t mem_depth,
    input weight_t mem_weight,
    input logic mem_err,

    output logic fill_valid,
    input logic fill_ready,
    output logic [MSHR_W-1:0] fill_mshr,
    output fill_src_e fill_src,
    output count_t fill_now,
    output depth_t fill_depth,
    output weight_t fill_weight
);

  bw_fb_if pipe ();
  bw_fb_wr_if mem ();
  bw_fill_if fill ();

  // Drive the interfaces from the pins
  assign pipe.alloc = alloc;
  assign pipe.alloc_idx = alloc_idx;
  assign pipe.merge = merge;
  assign pipe.merge_idx = merge_idx;
  assign pipe.merge_mask = merge_mask;
  assign pipe.merge_data = merge_data;
  assign pipe.merge_complete = merge_complete;
  assign pipe.line_wr = line_wr;
  assign pipe.line_idx = line_idx;
  assign pipe.line_data = line_data;
  assign pipe.line_poison = line_poison;
  assign pipe.rd_idx = rd_idx;

  assign mem.valid = mem_valid;
  assign mem.idx = mem_idx;
  assign mem.source = mem_source;
  assign mem.mask = mem_mask;
  assign mem.data = mem_data;
  assign mem.poison = mem_poison;
  assign mem.last = mem_last;
  assign mem.now = mem_now;
  assign mem.depth = mem_depth;
  assign mem.weight = mem_weight;
  assign mem.err = mem_err;

  assign fill.ready = fill_ready;

  // Leave out the buffers' read port. Its data, merge masks and poison come from the pins alone,
  // never from the fill events, and leaving it out keeps the proof small.
  bw_fill_buf #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_fill_buf (
      .clk  (clk),
      .rst_n(rst_n),
      .pipe (pipe.buffer),
      .mem  (mem.buffer),
      .fill (fill.src)
  );

  // Show the depth and the weight as zero where either is zero. The tag pipeline takes both in the
  // same cycle and uses them only as their product, so equal outputs here give equal products.
  assign fill_valid = fill.valid;
  assign fill_mshr = fill.fill.mshr;
  assign fill_src = fill.fill.src;
  assign fill_now = fill.fill.now;
  assign fill_depth = fill.fill.weight == '0 ? '0 : fill.fill.depth;
  assign fill_weight = fill.fill.depth == '0 ? '0 : fill.fill.weight;

  // Leave out the error bit. Stage A copies it into the op (op.fill.err). A search of rtl/ and
  // dv/checkers/ for reads of fill.err, of fill_data.err and of whole ops finds only the copies of
  // the op from stage to stage and the lint sinks, so nothing reads op.fill.err. The hold checks
  // a_fill_hold and a_fill_stable still compare the whole event with $stable, error bit included,
  // and this view does not cover them.

endmodule
