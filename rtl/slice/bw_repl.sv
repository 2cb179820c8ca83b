// Victim selection

module bw_repl #(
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
    input logic early_ok,
    input logic [NUM_WAYS-1:0] early_eligible,
    input logic [NUM_WAYS-1:0] early_invalid,
    input logic [NUM_WAYS-1:0] early_candidates,
    input bw_pkg::cost_t early_minimum,
    input logic early_decrement,
    input logic advance,
    output logic found,
    output logic [bw_pkg::WAY_W-1:0] victim,
    output logic victim_valid,
    output bw_pkg::cost_t [NUM_WAYS-1:0] cost_after,
    output logic [bw_pkg::LFSR_W-1:0] lfsr
);

  import bw_pkg::*;

  localparam int unsigned PICK_W = NUM_WAYS > 1 ? $clog2(NUM_WAYS) : 1;
  localparam logic [LFSR_W-1:0] SEED = LFSR_SEED_BASE + LFSR_W'(SLICE_INDEX);

  if (NUM_WAYS < 2 || NUM_WAYS > MAX_WAYS) begin : g_bad_ways
    $error("bw_repl: NUM_WAYS out of range");
  end

  logic [NUM_WAYS-1:0] eligible;
  logic [NUM_WAYS-1:0] late_eligible;
  logic [NUM_WAYS-1:0] late_invalid;
  logic [NUM_WAYS-1:0] late_candidates;
  cost_t late_minimum;
  logic late_decrement;
  logic [NUM_WAYS-1:0] lost_valid;
  logic [NUM_WAYS-1:0] early_now_invalid;
  logic early_use_invalid;
  logic [NUM_WAYS-1:0] candidates;
  logic use_invalid;
  logic decrement;
  cost_t minimum;
  logic [PICK_W-1:0] start;
  logic [PICK_W-1:0] pick;

  // Sort the ways again from the row of this stage
  bw_repl_eligible #(
      .NUM_WAYS(NUM_WAYS)
  ) u_late (
      .valid           (valid),
      .pending         (pending),
      .mask            (mask),
      .on              (on),
      .cost            (cost),
      .eligible        (late_eligible),
      .eligible_invalid(late_invalid),
      .candidates      (late_candidates),
      .minimum         (late_minimum),
      .decrement       (late_decrement)
  );

  // Correct the sort of the stage before for ways that have since become invalid. An eligible
  // way that turns invalid joins the invalid candidates, which always win over the cost levels.
  assign lost_valid = early_eligible & ~early_invalid & ~valid;
  assign early_now_invalid = early_invalid | lost_valid;
  assign early_use_invalid = |early_now_invalid;

  always_comb begin
    if (early_ok) begin
      eligible = early_eligible;
      use_invalid = early_use_invalid;
      candidates = early_use_invalid ? early_now_invalid : early_candidates;
      minimum = early_minimum;
      decrement = early_decrement && !(|lost_valid);
    end else begin
      eligible = late_eligible;
      use_invalid = |late_invalid;
      candidates = late_candidates;
      minimum = late_minimum;
      decrement = late_decrement;
    end
  end

  // Lower every eligible way by the minimum
  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      cost_after[way] = decrement && eligible[way] ? cost[way] - minimum : cost[way];
    end
  end

  // Pick the first candidate at or after the LFSR start
  assign start = PICK_W'(lfsr_start_way(lfsr, NUM_WAYS));

  bw_pick_from #(
      .N(NUM_WAYS)
  ) u_pick (
      .req  (candidates),
      .start(start),
      .found(found),
      .idx  (pick)
  );

  assign victim = WAY_W'(pick);
  assign victim_valid = found && !use_invalid;

  // Step the LFSR once per allocation
  bw_lfsr #(
      .WIDTH(LFSR_W)
  ) u_lfsr (
      .clk    (clk),
      .rst_n  (rst_n),
      .seed   (SEED),
      .advance(advance),
      .value  (lfsr)
  );

endmodule
