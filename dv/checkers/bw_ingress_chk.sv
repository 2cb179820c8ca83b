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

  // Stay silent until the first reset and at each edge that releases reset
  // The reset copies and the testbench's reset start from random state and can read low for up to
  // three edges before the first reset reaches the unit, so a reset counts once it was low at four.
  // Simulation may start from random state, and the unit's reset is a register that changes at the
  // release edge, where a simulator may evaluate disable iff on its new value.
  logic reset_seen = 1'b0;
  logic [1:0] reset_lows_q = '0;
  logic running_q = 1'b0;
  logic checks_off;

  assign checks_off = !rst_n || !running_q;

  always_ff @(posedge clk) begin
    reset_lows_q <= rst_n ? '0 : reset_lows_q + 2'(reset_lows_q != '1);
    if (!rst_n && reset_lows_q == '1) begin
      reset_seen <= 1'b1;
    end
    running_q <= reset_seen && rst_n;
  end

  // Judge the master two cycles late
  // The unit's reset follows the block's reset by two cycles, and the master may drop or change a
  // transfer in its own reset. Each rule of the master is therefore checked two cycles late, once
  // the unit's reset shows that neither side was in reset over the cycles that the rule spans.
  logic [2:0] settled_q = '0;
  logic judged;

  always_ff @(posedge clk) begin
    settled_q <= {settled_q[1:0], rst_n && reset_seen};
  end

  assign judged = &settled_q;

  // Read address channel from the master
  a_ar_valid_held :
  assert property (@(posedge clk) disable iff (checks_off)
      judged && $past(arvalid && !arready, 3) |-> $past(arvalid, 2));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (checks_off)
      judged && $past(arvalid && !arready, 3) |->
      $past({arid, araddr, arlen, arsize, arburst, aruser}, 2) ==
      $past({arid, araddr, arlen, arsize, arburst, aruser}, 3));

  // Write address and data channels from the master
  a_aw_valid_held :
  assert property (@(posedge clk) disable iff (checks_off)
      judged && $past(awvalid && !awready, 3) |-> $past(awvalid, 2));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (checks_off)
      judged && $past(awvalid && !awready, 3) |->
      $past({awid, awaddr, awlen, awsize, awburst, awuser}, 2) ==
      $past({awid, awaddr, awlen, awsize, awburst, awuser}, 3));
  a_w_valid_held :
  assert property (@(posedge clk) disable iff (checks_off)
      judged && $past(wvalid && !wready, 3) |-> $past(wvalid, 2));
  a_w_stable :
  assert property (@(posedge clk) disable iff (checks_off)
      judged && $past(wvalid && !wready, 3) |->
      $past({wdata, wstrb, wlast}, 2) == $past({wdata, wstrb, wlast}, 3));
  a_wlast_matches_len :
  assert property (@(posedge clk) disable iff (checks_off)
      judged && $past(wvalid && wready, 2) |-> $past(wlast == last_beat, 2));

  // Nothing accepted before initialization or in reset
  a_ar_needs_enable :
  assert property (@(posedge clk) !(enable && rst_n) |-> !arready);
  a_aw_needs_enable :
  assert property (@(posedge clk) !(enable && rst_n) |-> !awready);
  a_w_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !wready);

  // Reorder entries are taken only when offered
  a_rd_alloc_avail :
  assert property (@(posedge clk) disable iff (checks_off) rd_alloc |-> rd_avail);
  a_wr_alloc_avail :
  assert property (@(posedge clk) disable iff (checks_off) wr_alloc |-> wr_avail);
  a_rd_alloc_handshake :
  assert property (@(posedge clk) disable iff (checks_off) rd_alloc == (arvalid && arready));

  // Request channel to the slices
  a_req_valid_held :
  assert property (@(posedge clk) disable iff (checks_off) req_valid && !req_ready |=> req_valid);
  a_req_stable :
  assert property (@(posedge clk) disable iff (checks_off) req_valid && !req_ready |=> $stable(
      {req_slice, req}
  ));
  a_req_home :
  assert property (@(posedge clk) disable iff (checks_off) req_valid |-> req_slice == home_slice(
      req.line, NUM_SLICES
  ));
  a_req_tag :
  assert property (@(posedge clk) disable iff (checks_off)
      req_valid |-> req.tag.port == PORT_W'(PORT_INDEX) && req.tag.write == req.write);
  a_req_stash :
  assert property (@(posedge clk) disable iff (checks_off)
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
