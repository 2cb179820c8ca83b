// Victim selection checker

module bw_repl_chk #(
    parameter int unsigned NUM_WAYS = 16,
    parameter int unsigned SLICE_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_WAYS-1:0] valid,
    input logic [NUM_WAYS-1:0] pending,
    input logic [NUM_WAYS-1:0] mask,
    input logic [NUM_WAYS-1:0] on,
    input bw_pkg::cost_t [NUM_WAYS-1:0] cost,
    input logic advance,
    input logic found,
    input logic [bw_pkg::WAY_W-1:0] victim,
    input logic victim_valid,
    input bw_pkg::cost_t [NUM_WAYS-1:0] cost_after,
    input logic [bw_pkg::LFSR_W-1:0] lfsr
);

  import bw_pkg::*;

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

  localparam logic [LFSR_W-1:0] SEED = LFSR_SEED_BASE + LFSR_W'(SLICE_INDEX);
  localparam int unsigned PICK_W = NUM_WAYS > 1 ? $clog2(NUM_WAYS) : 1;

  logic [NUM_WAYS-1:0] eligible;
  logic [NUM_WAYS-1:0] expected_candidates;
  cost_t [NUM_WAYS-1:0] expected_cost;
  logic [WAY_W-1:0] expected_victim;
  logic [WAY_W-1:0] start;
  logic [PICK_W-1:0] victim_index;
  logic unused_victim;

  assign eligible = mask & on & ~pending;
  assign start = lfsr_start_way(lfsr, NUM_WAYS);
  assign victim_index = victim[PICK_W-1:0];
  assign unused_victim = ^victim;

  // Restate the victim rule way by way
  always_comb begin
    int unsigned lowest;
    int unsigned way;
    lowest = 3;
    way = 0;
    expected_victim = '0;
    expected_cost = cost;
    expected_candidates = eligible & ~valid;
    if (expected_candidates == '0) begin
      for (int unsigned w = 0; w < NUM_WAYS; w++) begin
        if (eligible[w] && int'(cost[w]) < lowest) begin
          lowest = int'(cost[w]);
        end
      end
      for (int unsigned w = 0; w < NUM_WAYS; w++) begin
        if (eligible[w]) begin
          expected_cost[w] = cost[w] - cost_t'(lowest);
          expected_candidates[w] = expected_cost[w] == '0;
        end
      end
    end
    for (int unsigned step = NUM_WAYS; step > 0; step--) begin
      way = int'(start) + step - 1;
      if (way >= NUM_WAYS) begin
        way -= NUM_WAYS;
      end
      if (expected_candidates[way]) begin
        expected_victim = WAY_W'(way);
      end
    end
  end

  // Check only rows that hold known values. Stage D offers a row in every cycle, also when it holds
  // no miss, and on a four-state simulator such a row may be unknown. A miss decided from an
  // unknown row shows as an unknown outcome in the commit record, which the testbench refuses.
  logic row_known;
  assign row_known = !$isunknown({valid, pending, mask, on, cost});

  // Victim rule
  a_found :
  assert property (@(posedge clk) disable iff (checks_off) row_known |-> found == |eligible);

  a_victim_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      row_known && found |-> 32'(victim) < NUM_WAYS && mask[victim_index] && !pending[victim_index]);

  a_victim_on :
  assert property (@(posedge clk) disable iff (checks_off) row_known && found |-> on[victim_index]);

  a_victim_rule :
  assert property (@(posedge clk) disable iff (checks_off)
      row_known && found |-> victim == expected_victim);

  a_victim_valid :
  assert property (@(posedge clk) disable iff (checks_off)
      row_known && found |-> victim_valid == valid[victim_index]);

  a_cost_after :
  assert property (@(posedge clk) disable iff (checks_off) row_known |-> cost_after == expected_cost);

  // LFSR sequence
  a_lfsr_seed :
  assert property (@(posedge clk) disable iff (checks_off) $past(!rst_n) |-> lfsr == SEED);

  a_lfsr_step :
  assert property (@(posedge clk) disable iff (checks_off) $past(
      rst_n
  ) && $past(
      advance
  ) |-> lfsr == lfsr_next(
      $past(lfsr)
  ));

  a_lfsr_hold :
  assert property (@(posedge clk) disable iff (checks_off) $past(
      rst_n
  ) && !$past(
      advance
  ) |-> lfsr == $past(
      lfsr
  ));

endmodule

bind bw_repl bw_repl_chk #(
    .NUM_WAYS   (NUM_WAYS),
    .SLICE_INDEX(SLICE_INDEX)
) u_bw_repl_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid       (valid),
    .pending     (pending),
    .mask        (mask),
    .on          (on),
    .cost        (cost),
    .advance     (advance),
    .found       (found),
    .victim      (victim),
    .victim_valid(victim_valid),
    .cost_after  (cost_after),
    .lfsr        (lfsr)
);
