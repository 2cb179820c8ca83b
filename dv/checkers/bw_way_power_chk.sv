// Way power controller checks

module bw_way_power_chk
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned NUM_WAYS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [MAX_WAYS-1:0] enable,
    input logic done,
    input way_power_e [MAX_WAYS-1:0] state,
    input logic [MAX_WAYS-1:0] power_good,
    input logic [MAX_WAYS-1:0] power_req,
    input logic [MAX_WAYS-1:0] fault,
    input logic ready,
    input logic drain_start,
    input logic [MAX_WAYS-1:0] drain_ways,
    input logic drain_done,
    input way_power_t [NUM_SLICES-1:0] slice_power
);

  localparam logic [MAX_WAYS-1:0] BUILT_WAYS = {MAX_WAYS{1'b1}} >> (MAX_WAYS - NUM_WAYS);
  localparam int unsigned LATE_WAIT = 64;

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

  // Sort the ways by state, with the vectors of the first slice
  logic [MAX_WAYS-1:0] on;
  logic [MAX_WAYS-1:0] off;
  logic [MAX_WAYS-1:0] draining;
  logic [MAX_WAYS-1:0] waking;
  logic [MAX_WAYS-1:0] lookup;
  logic [MAX_WAYS-1:0] eligible;
  logic [MAX_WAYS-1:0] shutdown;

  always_comb begin
    for (int unsigned w = 0; w < MAX_WAYS; w++) begin
      on[w] = state[w] == WAY_ON;
      off[w] = state[w] == WAY_OFF;
      draining[w] = state[w] == WAY_DRAINING;
      waking[w] = state[w] == WAY_WAKING;
    end
  end

  assign lookup = slice_power[0].lookup;
  assign eligible = slice_power[0].eligible;
  assign shutdown = slice_power[0].shutdown;

  // Send every slice the same vectors
  for (genvar s = 1; s < NUM_SLICES; s++) begin : g_copy
    a_copies_equal :
    assert property (@(posedge clk) disable iff (checks_off) slice_power[s] == slice_power[0]);
  end

  // Follow the states of each way
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    a_reset_waking :
    assert property (@(posedge clk) disable iff (!reset_seen)
        !$past(rst_n) |-> waking[w] && power_req[w] && shutdown[w] && !lookup[w] && !eligible[w]);

    a_state_step :
    assert property (@(posedge clk) disable iff (checks_off)
        $past(rst_n) && !$stable(state[w]) |->
        ($past(on[w]) && draining[w]) || ($past(draining[w]) && off[w])
        || ($past(off[w]) && waking[w]) || ($past(waking[w]) && on[w]));

    a_drain_on_write :
    assert property (@(posedge clk) disable iff (checks_off)
        $past(on[w]) && draining[w] |-> $past(start && !enable[w]));

    a_leave_on_write :
    assert property (@(posedge clk) disable iff (checks_off)
        start && on[w] && !enable[w] |=> draining[w]);

    a_wake_on_write :
    assert property (@(posedge clk) disable iff (checks_off)
        $past(off[w]) && waking[w] |-> $past(start && enable[w]));

    a_join_on_write :
    assert property (@(posedge clk) disable iff (checks_off)
        start && off[w] && enable[w] |=> waking[w]);

    a_off_after_power_good :
    assert property (@(posedge clk) disable iff (checks_off)
        $past(draining[w]) && off[w] |-> $past(shutdown[w] && !power_good[w]));

    a_on_after_power_good :
    assert property (@(posedge clk) disable iff (checks_off)
        $past(waking[w]) && on[w] |-> $past(!shutdown[w] || power_good[w]));

    // Derive the vectors from the state
    a_eligible_when_on :
    assert property (@(posedge clk) disable iff (checks_off) eligible[w] == on[w]);

    a_lookup_when_on_or_draining :
    assert property (@(posedge clk) disable iff (checks_off)
        lookup[w] == (on[w] || (draining[w] && !shutdown[w])));

    a_shutdown_when_off :
    assert property (@(posedge clk) disable iff (checks_off) off[w] |-> shutdown[w]);

    a_running_when_on :
    assert property (@(posedge clk) disable iff (checks_off) on[w] |-> !shutdown[w]);

    a_shutdown_stays_in_drain :
    assert property (@(posedge clk) disable iff (checks_off)
        draining[w] && shutdown[w] |=> shutdown[w]);

    a_shutdown_at_drain_done :
    assert property (@(posedge clk) disable iff (checks_off)
        draining[w] && !shutdown[w] && drain_done |=> shutdown[w] && !lookup[w]);

    a_shutdown_ends_at_power_good :
    assert property (@(posedge clk) disable iff (checks_off)
        $fell(shutdown[w]) |-> $past(waking[w] && power_good[w]));

    // Request the supply one cycle behind the state
    a_req_follows_state :
    assert property (@(posedge clk) disable iff (checks_off)
        $past(rst_n) |-> power_req[w] == $past(on[w] || waking[w] || (draining[w] && !shutdown[w])));

    a_req_falls_after_shutdown :
    assert property (@(posedge clk) disable iff (checks_off)
        $fell(power_req[w]) |-> $past(shutdown[w]) && !$past(shutdown[w], 2));

    a_supply_off_only_in_shutdown :
    assert property (@(posedge clk) disable iff (checks_off) !power_req[w] |-> shutdown[w]);
  end

  // Keep the ways above the build off and quiet
  a_absent_ways_off :
  assert property (@(posedge clk) disable iff (checks_off)
      (off | BUILT_WAYS) == '1 &&
      ((power_req | power_good | lookup | eligible | shutdown | fault) & ~BUILT_WAYS) == '0);

  // Name the supply faults of each cycle by the way states
  logic [MAX_WAYS-1:0] good_q;
  logic [MAX_WAYS-1:0] fell;
  logic [MAX_WAYS-1:0] rose;
  logic [MAX_WAYS-1:0] fault_fall_on;
  logic [MAX_WAYS-1:0] fault_fall_draining;
  logic [MAX_WAYS-1:0] fault_fall_waking;
  logic [MAX_WAYS-1:0] fault_rise_off;
  logic [MAX_WAYS-1:0] fault_expected;

  always_ff @(posedge clk) begin
    good_q <= power_good;
  end

  assign fell = good_q & ~power_good;
  assign rose = ~good_q & power_good;
  assign fault_fall_on = fell & on;
  assign fault_fall_draining = fell & draining & ~shutdown;
  assign fault_fall_waking = fell & waking & ~shutdown;
  assign fault_rise_off = rose & off;
  assign fault_expected = fault_fall_on | fault_fall_draining | fault_fall_waking | fault_rise_off;

  // Pulse a fault in the cycle after its edge, and only then
  a_fault_only_when_named :
  assert property (@(posedge clk) disable iff (checks_off)
      $past(rst_n) |-> (fault & ~$past(fault_expected)) == '0);

  a_fault_when_named :
  assert property (@(posedge clk) disable iff (checks_off)
      $past(rst_n) && $past(running_q) |-> (~fault & $past(fault_expected)) == '0);

  // Start a drain for the leaving ways only
  a_drain_start_after_write :
  assert property (@(posedge clk) disable iff (checks_off)
      drain_start |-> $past(start) && drain_ways != '0);

  a_drain_start_with_leaving :
  assert property (@(posedge clk) disable iff (checks_off)
      start && (on & ~enable) != '0 |=> drain_start);

  a_drain_ways_leaving :
  assert property (@(posedge clk) disable iff (checks_off)
      $past(start) && $past(rst_n) |-> drain_ways == (draining & $past(on)));

  a_drain_ways_stable :
  assert property (@(posedge clk) disable iff (checks_off)
      (draining & ~shutdown) != '0 && !$past(start) |-> $stable(drain_ways));

  a_drain_done_in_drain :
  assert property (@(posedge clk) disable iff (checks_off)
      drain_done |-> (draining & ~shutdown) != '0);

  // Complete each transition once, in its first cycle without a draining or waking way
  logic open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= start || (open_q && !done);
    end
  end

  a_done_in_transition :
  assert property (@(posedge clk) disable iff (checks_off) done |-> open_q);

  a_done_settled :
  assert property (@(posedge clk) disable iff (checks_off) done |-> (draining | waking) == '0);

  a_done_first_settled :
  assert property (@(posedge clk) disable iff (checks_off)
      open_q && (draining | waking) == '0 |-> done);

  a_done_once :
  assert property (@(posedge clk) disable iff (checks_off) done && !start |=> !done);

  // Hold ready once every way is on
  a_ready_when_all_on :
  assert property (@(posedge clk) disable iff (checks_off) (on | ~BUILT_WAYS) == '1 |-> ready);

  a_ready_after_all_on :
  assert property (@(posedge clk) disable iff (checks_off)
      $rose(ready) |-> (on | ~BUILT_WAYS) == '1);

  a_ready_sticky :
  assert property (@(posedge clk) disable iff (checks_off) ready |=> ready);

  // Count the cycles a joining way waits for power-good
  logic [MAX_WAYS-1:0] joining_q;
  logic [MAX_WAYS-1:0][7:0] wait_q;
  logic late_power_good;

  always_ff @(posedge clk) begin
    for (int unsigned w = 0; w < MAX_WAYS; w++) begin
      if (!rst_n) begin
        joining_q[w] <= 1'b0;
        wait_q[w] <= '0;
      end else if (start && off[w] && enable[w]) begin
        joining_q[w] <= 1'b1;
        wait_q[w] <= '0;
      end else if (!waking[w] || !shutdown[w]) begin
        joining_q[w] <= 1'b0;
      end else if (wait_q[w] != '1) begin
        wait_q[w] <= wait_q[w] + 1'b1;
      end
    end
  end

  always_comb begin
    late_power_good = 1'b0;
    for (int unsigned w = 0; w < MAX_WAYS; w++) begin
      if (joining_q[w] && waking[w] && shutdown[w] && power_good[w] && 32'(wait_q[w]) > LATE_WAIT) begin
        late_power_good = 1'b1;
      end
    end
  end

  // Cover each step of a way and a late power-good
  c_way_on_to_draining :
  cover property (@(posedge clk) disable iff (checks_off) ($past(on) & draining) != '0);

  c_way_draining_to_off :
  cover property (@(posedge clk) disable iff (checks_off) ($past(draining) & off) != '0);

  c_way_off_to_waking :
  cover property (@(posedge clk) disable iff (checks_off) ($past(off) & waking) != '0);

  c_way_waking_to_on :
  cover property (@(posedge clk) disable iff (checks_off) ($past(waking) & on) != '0);

  c_way_late_power_good :
  cover property (@(posedge clk) disable iff (checks_off) late_power_good);

  // Cover each kind of supply fault
  c_fault_fall_on :
  cover property (@(posedge clk) disable iff (checks_off) fault_fall_on != '0);

  c_fault_fall_draining :
  cover property (@(posedge clk) disable iff (checks_off) fault_fall_draining != '0);

  c_fault_fall_waking :
  cover property (@(posedge clk) disable iff (checks_off) fault_fall_waking != '0);

  c_fault_rise_off :
  cover property (@(posedge clk) disable iff (checks_off) fault_rise_off != '0);

endmodule

bind bw_way_power bw_way_power_chk #(
    .NUM_SLICES(NUM_SLICES),
    .NUM_WAYS  (NUM_WAYS)
) u_bw_way_power_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .enable     (enable),
    .done       (done),
    .state      (state),
    .power_good (power_good),
    .power_req  (power_req),
    .fault      (fault),
    .ready      (ready),
    .drain_start(drain_start),
    .drain_ways (drain_ways),
    .drain_done (drain_done),
    .slice_power(slice_power)
);
