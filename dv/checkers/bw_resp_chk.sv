// Response unit assertions

module bw_resp_chk
  import bw_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input logic rvalid,
    input logic rready,
    input logic [AXI_ID_W-1:0] rid,
    input logic [DATA_W-1:0] rdata,
    input logic [AXI_RESP_W-1:0] rresp,
    input logic rlast,
    input logic bvalid,
    input logic bready,
    input logic [AXI_ID_W-1:0] bid,
    input logic [AXI_RESP_W-1:0] bresp,
    input logic rsp_valid,
    input logic [PORT_W-1:0] rsp_port,
    input logic ram_rd_en,
    input logic [$clog2(RD_ROB_ENTRIES)-1:0] ram_rd_addr,
    input logic ram_wr_en,
    input logic [$clog2(RD_ROB_ENTRIES)-1:0] ram_wr_addr,
    input logic stage_valid,
    input logic cur_load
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

  // Judge the reset only from the second edge, because the first one may come at time 0 from random state
  logic edge_seen = 1'b0;

  always_ff @(posedge clk) begin
    edge_seen <= 1'b1;
  end

  // Read and write response channels
  a_r_valid_held :
  assert property (@(posedge clk) disable iff (checks_off) rvalid && !rready |=> rvalid);
  a_r_stable :
  assert property (@(posedge clk) disable iff (checks_off) rvalid && !rready |=> $stable(
      {rid, rdata, rresp, rlast}
  ));
  a_b_valid_held :
  assert property (@(posedge clk) disable iff (checks_off) bvalid && !bready |=> bvalid);
  a_b_stable :
  assert property (@(posedge clk) disable iff (checks_off) bvalid && !bready |=> $stable({bid, bresp}));
  a_r_quiet_in_reset :
  assert property (@(posedge clk) edge_seen && !rst_n |=> !rvalid && !bvalid);

  // Answers arrive for this port only
  a_rsp_port :
  assert property (@(posedge clk) disable iff (checks_off)
      rsp_valid |-> rsp_port == PORT_W'(PORT_INDEX));

  // Reorder RAM hazards: never read an address being written, never read past an unloaded line
  a_ram_read_write :
  assert property (@(posedge clk) disable iff (checks_off)
      ram_rd_en && ram_wr_en |-> ram_rd_addr != ram_wr_addr);
  a_ram_read_consumed :
  assert property (@(posedge clk) disable iff (checks_off) ram_rd_en && stage_valid |-> cur_load);

endmodule

bind bw_resp bw_resp_chk #(
    .PORT_INDEX(PORT_INDEX)
) u_resp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rvalid(axi.rvalid),
    .rready(axi.rready),
    .rid(axi.rid),
    .rdata(axi.rdata),
    .rresp(axi.rresp),
    .rlast(axi.rlast),
    .bvalid(axi.bvalid),
    .bready(axi.bready),
    .bid(axi.bid),
    .bresp(axi.bresp),
    .rsp_valid(rsp.valid),
    .rsp_port(rsp.rsp.tag.port),
    .ram_rd_en(u_rd_data.rd_en),
    .ram_rd_addr(u_rd_data.rd_addr),
    .ram_wr_en(u_rd_data.wr_en),
    .ram_wr_addr(u_rd_data.wr_addr),
    .stage_valid(stage_valid_q),
    .cur_load(cur_load)
);
