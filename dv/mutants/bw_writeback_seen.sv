// Write-back unit as the fill buffers read its depth and weight

module bw_writeback_seen
  import bw_pkg::*;
#(
    parameter int unsigned NUM_MSHRS = 48
) (
    input logic clk,
    input logic rst_n,
    input count_t [NUM_CORES-1:0] issued,
    input weight_t weight,

    input logic match_valid,
    input line_addr_t match_line,
    input logic advance,
    input logic alloc,
    input line_addr_t alloc_line,
    input logic data_valid,
    input logic [WB_W-1:0] data_entry,
    input line_data_t data,
    input word_mask_t poison,

    input logic fetch_valid,
    input fetch_t fetch,

    input logic awready,
    input logic wready,
    input logic bvalid,
    input logic [MEM_ID_W-1:0] bid,
    input logic [AXI_RESP_W-1:0] bresp,
    input logic arready,
    input logic rvalid,
    input logic [MEM_ID_W-1:0] rid,
    input logic [DATA_W-1:0] rdata,
    input logic [AXI_RESP_W-1:0] rresp,
    input logic rlast,

    output depth_t fb_depth,
    output weight_t fb_weight
);

  bw_wb_if pipe ();
  bw_fetch_if order ();
  bw_fb_wr_if fb ();
  bw_axi_mem_if mem ();
  wb_err_t wb_err;
  mem_stray_t stray;
  logic [WB_ENTRIES-1:0] busy;
  depth_t in_flight;

  // Drive the interfaces from the pins
  assign pipe.match_valid = match_valid;
  assign pipe.match_line = match_line;
  assign pipe.advance = advance;
  assign pipe.alloc = alloc;
  assign pipe.alloc_line = alloc_line;
  assign pipe.data_valid = data_valid;
  assign pipe.data_entry = data_entry;
  assign pipe.data = data;
  assign pipe.poison = poison;

  assign order.valid = fetch_valid;
  assign order.fetch = fetch;

  assign mem.awready = awready;
  assign mem.wready = wready;
  assign mem.bvalid = bvalid;
  assign mem.bid = bid;
  assign mem.bresp = bresp;
  assign mem.arready = arready;
  assign mem.rvalid = rvalid;
  assign mem.rid = rid;
  assign mem.rdata = rdata;
  assign mem.rresp = rresp;
  assign mem.rlast = rlast;

  bw_writeback #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_writeback (
      .clk      (clk),
      .rst_n    (rst_n),
      .issued   (issued),
      .weight   (weight),
      .pipe     (pipe.wbuf),
      .fetch    (order.dst),
      .fb       (fb.src),
      .mem      (mem.master),
      .wb_err   (wb_err),
      .stray    (stray),
      .busy     (busy),
      .in_flight(in_flight)
  );

  // Show the depth and the weight as zero where either is zero. The fill buffers pass both on in
  // one event and the tag pipeline uses them only as their product, so equal outputs here give
  // equal products. No other output and no register depends on the copy path's depth.
  assign fb_depth = fb.weight == '0 ? '0 : fb.depth;
  assign fb_weight = fb.depth == '0 ? '0 : fb.weight;

endmodule
