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
    input bw_pkg::cost_t [NUM_WAYS-1:0] cost,
    input logic advance,
    output logic found,
    output logic [bw_pkg::WAY_W-1:0] victim,
    output logic victim_valid,
    output bw_pkg::cost_t [NUM_WAYS-1:0] cost_after,
    output logic [bw_pkg::LFSR_W-1:0] lfsr
);

  import bw_pkg::*;

  localparam int unsigned PICK_W = NUM_WAYS > 1 ? $clog2(NUM_WAYS) : 1;
  localparam int unsigned COST_LEVELS = 2 ** COST_W;
  localparam logic [LFSR_W-1:0] SEED = LFSR_SEED_BASE + LFSR_W'(SLICE_INDEX);

  if (NUM_WAYS < 2 || NUM_WAYS > MAX_WAYS) begin : g_bad_ways
    $error("bw_repl: NUM_WAYS out of range");
  end

  logic [NUM_WAYS-1:0] eligible;
  logic [NUM_WAYS-1:0] eligible_invalid;
  logic [COST_LEVELS-1:0][NUM_WAYS-1:0] eligible_at;
  logic [COST_LEVELS-1:0] level_used;
  logic use_invalid;
  logic decrement;
  cost_t minimum;
  logic [NUM_WAYS-1:0] candidates;
  logic [PICK_W-1:0] start;
  logic [PICK_W-1:0] pick;

  // Sort eligible ways by state and cost
  assign eligible = mask & ~pending;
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
