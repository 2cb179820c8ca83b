// Supply fault cover points

module bw_way_fault_cover
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input way_power_e [MAX_WAYS-1:0] state,
    input logic [MAX_WAYS-1:0] power_good,
    input logic [MAX_WAYS-1:0] shutdown
);

  // Stay silent until the first reset and at each edge that releases reset
  // The reset copies and the testbench's reset start from random state and can read low for up to
  // three edges before the first reset reaches the unit, so a reset counts once it was low at four.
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

  // Sort the ways by state
  logic [MAX_WAYS-1:0] off;
  logic [MAX_WAYS-1:0] draining;
  logic [MAX_WAYS-1:0] waking;

  always_comb begin
    for (int unsigned w = 0; w < MAX_WAYS; w++) begin
      off[w] = state[w] == WAY_OFF;
      draining[w] = state[w] == WAY_DRAINING;
      waking[w] = state[w] == WAY_WAKING;
    end
  end

  // Take the changes of the synchronized power-good
  logic [MAX_WAYS-1:0] good_q;
  logic [MAX_WAYS-1:0] shutdown_q;
  logic [MAX_WAYS-1:0] fell;

  always_ff @(posedge clk) begin
    good_q <= power_good;
    shutdown_q <= shutdown;
  end

  assign fell = good_q & ~power_good;

  // Cover the expected fall in the first cycle of shutdown, X + 1
  c_supply_fall_at_drain_shutdown :
  cover property (@(posedge clk) disable iff (checks_off) (fell & draining & shutdown & ~shutdown_q) != '0);

  // Cover a draining way that is off right after its shutdown, because its power-good was already low
  c_way_off_right_after_shutdown :
  cover property (@(posedge clk) disable iff (checks_off)
      ($past(draining & shutdown & ~shutdown_q & ~power_good) & off) != '0);

  // Cover a joining way whose power-good is already high in its first waking cycle
  c_way_joins_with_power_good_high :
  cover property (@(posedge clk) disable iff (checks_off) ($past(off) & waking & power_good) != '0);

endmodule

bind bw_way_power bw_way_fault_cover u_bw_way_fault_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .state     (state),
    .power_good(power_good),
    .shutdown  (slice_power[0].shutdown)
);
