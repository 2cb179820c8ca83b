// Write address queue and W beat collection

module bw_wr_collect
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input logic awvalid,
    output logic awready,
    input logic [AXI_ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic [AXI_SIZE_W-1:0] awsize,
    input logic [AXI_BURST_W-1:0] awburst,
    input logic [AXI_AWUSER_W-1:0] awuser,
    input logic wvalid,
    output logic wready,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,

    input logic [NUM_REQUESTERS-1:0][PART_W-1:0] part_map,
    input logic stash_en,

    output logic done,
    output rob_info_t info,
    output line_addr_t line,
    output logic [SLICE_W-1:0] slice,
    output byte_mask_t mask,
    output line_data_t data,
    output logic [AXI_ARUSER_W-1:0] user,
    output logic stash,
    output cost_t stash_cost,
    output logic [PART_W-1:0] part,
    output logic [SEQ_W-1:0] seq,
    input logic take
);

  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned HALVES = LINE_BYTES / STRB_W;

  typedef struct packed {
    rob_info_t info;
    line_addr_t line;
    logic [SLICE_W-1:0] slice;
    logic [AXI_ARUSER_W-1:0] user;
    logic stash;
    cost_t stash_cost;
    logic [PART_W-1:0] part;
    logic [SEQ_W-1:0] seq;
  } aw_entry_t;

  aw_entry_t aw_in;
  aw_entry_t head;
  logic aw_push_ready;
  logic head_valid;
  logic aw_fire;
  logic w_fire;
  logic last_beat;
  logic first_beat;
  logic [$clog2(AW_DEPTH+1)-1:0] unused_aw_count;
  logic [SEQ_W-1:0] seq_q;
  logic [AXI_LEN_W-1:0] beat_q;
  logic [OFFSET_W-1:0] next_offset_q;
  logic [OFFSET_W-1:0] beat_offset;
  logic [OFFSET_W-1:0] size_low;
  logic [OFFSET_W-1:0] beat_aligned;
  logic [OFFSET_W-1:0] wrap_low;
  logic [OFFSET_W:0] beat_end;
  byte_mask_t window;
  byte_mask_t beat_mask;
  line_data_t wide_data;
  aw_entry_t done_entry_q;
  logic done_q;
  byte_mask_t mask_q;
  line_data_t data_q;
  byte_mask_t unused_mask;

  // Decode the burst at the AW handshake
  bw_burst_decode #(
      .NUM_SLICES(NUM_SLICES)
  ) u_decode (
      .addr(awaddr),
      .len(awlen),
      .size(awsize),
      .burst(awburst),
      .line(aw_in.line),
      .slice(aw_in.slice),
      .offset(aw_in.info.offset),
      .err(aw_in.info.err),
      .mask(unused_mask)
  );

  assign aw_in.info.id = awid;
  assign aw_in.info.len = awlen;
  assign aw_in.info.size = awsize;
  assign aw_in.info.burst = awburst;
  assign aw_in.user = awuser[AXI_ARUSER_W-1:0];
  assign aw_in.part = part_map[awuser[AXI_ARUSER_W-1:0]];
  assign aw_in.seq = seq_q;

  // Take a stash only from an I/O requester while stashing is enabled
  assign aw_in.stash = stash_en && awuser[USER_IO_BIT] && awuser[USER_STASH_BIT];
  assign aw_in.stash_cost = aw_in.stash ? awuser[USER_STASH_COST_LSB+:COST_W] : '0;

  assign awready = rst_n && enable && aw_push_ready;
  assign aw_fire = awvalid && awready;

  bw_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_DEPTH),
      .FALL_THROUGH(0)
  ) u_aw_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_fire),
      .in_ready(aw_push_ready),
      .in_data(aw_in),
      .out_valid(head_valid),
      .out_ready(w_fire && last_beat),
      .out_data(head),
      .count(unused_aw_count)
  );

  // Count accepted write bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (aw_fire) begin
      seq_q <= seq_q + SEQ_W'(1);
    end
  end

  // Accept a beat once the previous write has gone
  assign wready = rst_n && head_valid && (!done_q || take);
  assign w_fire = wvalid && wready;
  assign first_beat = beat_q == '0;
  assign last_beat = beat_q == head.info.len;

  // Find the bytes of this beat inside the line
  assign beat_offset = first_beat ? head.info.offset : next_offset_q;
  assign size_low = OFFSET_W'((32'd1 << head.info.size) - 1);
  assign beat_aligned = beat_offset & ~size_low;
  assign beat_end = (OFFSET_W + 1)'(beat_aligned) + (OFFSET_W + 1)'(size_low) + 1'b1;

  always_comb begin
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      window[b] = b >= 32'(beat_offset) && b < 32'(beat_end);
    end
  end

  assign beat_mask = window & {HALVES{wstrb}};
  assign wide_data = {HALVES{wdata}};

  // Step to the next beat address, wrapping inside a WRAP burst
  always_comb begin
    if (head.info.burst == BURST_WRAP) begin
      wrap_low = OFFSET_W'((((32'd1 + 32'(head.info.len)) << head.info.size)) - 1);
    end else begin
      wrap_low = '1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
      next_offset_q <= '0;
    end else if (w_fire) begin
      beat_q <= last_beat ? '0 : beat_q + AXI_LEN_W'(1);
      next_offset_q <= (beat_offset & ~wrap_low) | (OFFSET_W'(beat_end) & wrap_low);
    end
  end

  // Hold the finished write until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      done_entry_q <= '0;
    end else begin
      if (w_fire && last_beat) begin
        done_q <= 1'b1;
        done_entry_q <= head;
      end else if (take) begin
        done_q <= 1'b0;
      end
    end
  end

  // Merge the beat into the line
  // Bytes that no strobe wrote are cleared on the first beat, so the request carries no stale data.
  always_ff @(posedge clk) begin
    if (w_fire) begin
      for (int unsigned b = 0; b < LINE_BYTES; b++) begin
        if (beat_mask[b]) begin
          data_q[b*8+:8] <= wide_data[b*8+:8];
        end else if (first_beat) begin
          data_q[b*8+:8] <= '0;
        end
      end
      mask_q <= (first_beat ? '0 : mask_q) | beat_mask;
    end
  end

  assign done  = done_q;
  assign info  = done_entry_q.info;
  assign line  = done_entry_q.line;
  assign slice = done_entry_q.slice;
  assign user  = done_entry_q.user;
  assign stash = done_entry_q.stash;
  assign stash_cost = done_entry_q.stash_cost;
  assign part  = done_entry_q.part;
  assign seq   = done_entry_q.seq;
  assign mask  = mask_q;
  assign data  = data_q;

endmodule
