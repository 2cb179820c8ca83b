// Victim eligibility

module bw_repl_eligible #(
    parameter int unsigned NUM_WAYS = 16
) (
    input  logic          [NUM_WAYS-1:0] valid,
    input  logic          [NUM_WAYS-1:0] pending,
    input  logic          [NUM_WAYS-1:0] mask,
    input  logic          [NUM_WAYS-1:0] on,
    input  bw_pkg::cost_t [NUM_WAYS-1:0] cost,
    output logic          [NUM_WAYS-1:0] eligible,
    output logic          [NUM_WAYS-1:0] eligible_invalid,
    output logic          [NUM_WAYS-1:0] candidates,
    output bw_pkg::cost_t                minimum,
    output logic                         decrement
);

  import bw_pkg::*;

  localparam int unsigned COST_LEVELS = 2 ** COST_W;

  logic [COST_LEVELS-1:0][NUM_WAYS-1:0] eligible_at;
  logic [COST_LEVELS-1:0] level_used;
  logic use_invalid;

  // Sort eligible ways by state and cost
  assign eligible = mask & on & ~pending;
  assign eligible_invalid = eligible & ~valid;
  assign use_invalid = |eligible_invalid;

  always_comb begin
    for (int unsigned level = 0; level < COST_LEVELS; level++) begin
      for (int unsigned way = 0; way < NUM_WAYS; way++) begin
        eligible_at[level][way] = eligible[way] && valid[way] && cost[way] == cost_t'(level);
      end
      level_used[level] = |eligible_at[level];
    end
  end

  // Find the lowest cost present
  always_comb begin
    minimum = cost_t'(COST_LEVELS - 1);
    for (int level = COST_LEVELS - 2; level >= 0; level--) begin
      if (level_used[level]) begin
        minimum = cost_t'(level);
      end
    end
  end

  // Choose the candidate set
  assign candidates = use_invalid ? eligible_invalid : eligible_at[minimum];
  assign decrement  = !use_invalid && !level_used[0] && |eligible;

endmodule
