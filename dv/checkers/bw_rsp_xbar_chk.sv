// Response crossbar assertions

module bw_rsp_xbar_chk
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_SLICES-1:0] request,
    input logic [NUM_SLICES-1:0] grant,
    input logic load,
    input logic out_valid,
    input logic out_ready,
    input rsp_t out_rsp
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

  a_out_valid_held :
  assert property (@(posedge clk) disable iff (checks_off) out_valid && !out_ready |=> out_valid);
  a_out_stable :
  assert property (@(posedge clk) disable iff (checks_off) out_valid && !out_ready |=> $stable(
      out_rsp
  ));
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (checks_off) load |-> $onehot(
      grant
  ) && (grant & request) != '0);
  a_no_idle_input :
  assert property (@(posedge clk) disable iff (checks_off)
      (|request) && (!out_valid || out_ready) |-> load);

endmodule

bind bw_rsp_xbar bw_rsp_xbar_chk #(
    .NUM_SLICES(NUM_SLICES)
) u_rsp_xbar_chk (
    .clk(clk),
    .rst_n(rst_n),
    .request(request),
    .grant(grant),
    .load(load),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_rsp(out.rsp)
);
