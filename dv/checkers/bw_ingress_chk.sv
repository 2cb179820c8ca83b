// Ingress assertions

module bw_ingress_chk
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input logic arvalid,
    input logic arready,
    input logic [AXI_ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [AXI_LEN_W-1:0] arlen,
    input logic [AXI_SIZE_W-1:0] arsize,
    input logic [AXI_BURST_W-1:0] arburst,
    input logic [AXI_ARUSER_W-1:0] aruser,
    input logic awvalid,
    input logic awready,
    input logic [AXI_ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic [AXI_SIZE_W-1:0] awsize,
    input logic [AXI_BURST_W-1:0] awburst,
    input logic [AXI_AWUSER_W-1:0] awuser,
    input logic wvalid,
    input logic wready,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,
    input logic wlast,
    input logic last_beat,

    input logic rd_avail,
    input logic rd_alloc,
    input logic wr_avail,
    input logic wr_alloc,

    input logic req_valid,
    input logic req_ready,
    input logic [SLICE_W-1:0] req_slice,
    input req_t req
);

  // Read address channel from the master. Each antecedent also samples the reset, because the
  // master may drop a request in the cycle that releases reset, and a simulator that evaluates
  // disable iff on current values would not disable that attempt.
  a_ar_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && arvalid && !arready |=> arvalid);
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && arvalid && !arready |=> $stable(
      {arid, araddr, arlen, arsize, arburst, aruser}
  ));

  // Write address and data channels from the master
  a_aw_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && awvalid && !awready |=> awvalid);
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && awvalid && !awready |=> $stable(
      {awid, awaddr, awlen, awsize, awburst, awuser}
  ));
  a_w_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && wvalid && !wready |=> wvalid);
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && wvalid && !wready |=> $stable(
      {wdata, wstrb, wlast}
  ));
  a_wlast_matches_len :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && wready |-> wlast == last_beat);

  // Nothing accepted before initialization or in reset
  a_ar_needs_enable :
  assert property (@(posedge clk) !(enable && rst_n) |-> !arready);
  a_aw_needs_enable :
  assert property (@(posedge clk) !(enable && rst_n) |-> !awready);
  a_w_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !wready);

  // Reorder entries are taken only when offered
  a_rd_alloc_avail :
  assert property (@(posedge clk) disable iff (!rst_n) rd_alloc |-> rd_avail);
  a_wr_alloc_avail :
  assert property (@(posedge clk) disable iff (!rst_n) wr_alloc |-> wr_avail);
  a_rd_alloc_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) rd_alloc == (arvalid && arready));

  // Request channel to the slices
  a_req_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid);
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> $stable(
      {req_slice, req}
  ));
  a_req_home :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> req_slice == home_slice(
      req.line, NUM_SLICES
  ));
  a_req_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req.tag.port == PORT_W'(PORT_INDEX) && req.tag.write == req.write);
  a_req_stash :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> (req.stash ? req.write && req.io : req.stash_cost == '0));

endmodule

bind bw_ingress bw_ingress_chk #(
    .NUM_SLICES(NUM_SLICES),
    .PORT_INDEX(PORT_INDEX)
) u_ingress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .arid(axi.arid),
    .araddr(axi.araddr),
    .arlen(axi.arlen),
    .arsize(axi.arsize),
    .arburst(axi.arburst),
    .aruser(axi.aruser),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid(axi.awid),
    .awaddr(axi.awaddr),
    .awlen(axi.awlen),
    .awsize(axi.awsize),
    .awburst(axi.awburst),
    .awuser(axi.awuser),
    .wvalid(axi.wvalid),
    .wready(axi.wready),
    .wdata(axi.wdata),
    .wstrb(axi.wstrb),
    .wlast(axi.wlast),
    .last_beat(u_collect.last_beat),
    .rd_avail(rob.rd_avail),
    .rd_alloc(rob.rd_alloc),
    .wr_avail(rob.wr_avail),
    .wr_alloc(rob.wr_alloc),
    .req_valid(req.valid),
    .req_ready(req.ready),
    .req_slice(req.slice),
    .req(req.req)
);
