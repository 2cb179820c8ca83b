// FIFO checker

module bw_fifo_chk #(
    parameter  int unsigned WIDTH        = 8,
    parameter  int unsigned DEPTH        = 2,
    parameter  bit          FALL_THROUGH = 1'b0,
    localparam int unsigned COUNT_W      = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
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

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic push;
  logic pop;
  logic bypass;

  assign bypass = FALL_THROUGH && count == '0 && in_valid && out_ready;
  assign push = in_valid && in_ready && !bypass;
  assign pop = out_valid && out_ready && !bypass;

  // Occupancy limits
  if ((2 ** COUNT_W) - 1 > DEPTH) begin : g_count_range
    a_count_range :
    assert property (@(posedge clk) disable iff (checks_off) count <= FULL);
  end

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (checks_off) in_valid && in_ready |-> count != FULL);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid |-> count != '0 || (FALL_THROUGH && in_valid));

  a_ready_when_not_full :
  assert property (@(posedge clk) disable iff (checks_off) count != FULL |-> in_ready);

  // Count follows pushes and pops
  a_count_step :
  assert property (@(posedge clk) disable iff (checks_off) ##1 $past(
      rst_n
  ) |-> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  // Output held until taken. Data compare with ===, because an entry may carry unknown fields
  // that its kind does not use.
  a_out_stable :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && !out_ready |=> out_valid && out_data === $past(
      out_data
  ));

  // Entry stored while empty is the next output
  a_first_entry :
  assert property (@(posedge clk) disable iff (checks_off)
      count == '0 && push |=> out_valid && out_data === $past(
      in_data
  ));

  // Bypass shows the input
  if (FALL_THROUGH) begin : g_bypass
    a_bypass_data :
    assert property (@(posedge clk) disable iff (checks_off)
        count == '0 && in_valid |-> out_valid && out_data === in_data);
  end

  // Empty after reset
  a_reset_empty :
  assert property (@(posedge clk) disable iff (!reset_seen)
      !$past(rst_n) && rst_n |-> count == '0);

endmodule

bind bw_fifo bw_fifo_chk #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .FALL_THROUGH(FALL_THROUGH)
) u_bw_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
