// Victim choice proof harness

module bw_repl_fv
  import bw_pkg::*;
#(
    parameter int unsigned NUM_WAYS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_WAYS-1:0] row_valid,
    input logic [NUM_WAYS-1:0] uncorrectable,
    input logic [NUM_WAYS-1:0] pending,
    input logic [NUM_WAYS-1:0] mask,
    input logic [NUM_WAYS-1:0] on,
    input cost_t [NUM_WAYS-1:0] cost,
    input logic early_ok,
    input logic [NUM_WAYS-1:0] stale_eligible,
    input logic [NUM_WAYS-1:0] stale_invalid,
    input logic [NUM_WAYS-1:0] stale_candidates,
    input cost_t stale_minimum,
    input logic stale_decrement,
    input logic advance
);

  localparam int unsigned WAY_IDX_W = $clog2(NUM_WAYS);

  logic [NUM_WAYS-1:0] valid;
  logic [NUM_WAYS-1:0] sort_eligible;
  logic [NUM_WAYS-1:0] sort_invalid;
  logic [NUM_WAYS-1:0] sort_candidates;
  cost_t sort_minimum;
  logic sort_decrement;
  logic [NUM_WAYS-1:0] early_eligible;
  logic [NUM_WAYS-1:0] early_invalid;
  logic [NUM_WAYS-1:0] early_candidates;
  cost_t early_minimum;
  logic early_decrement;

  logic found;
  logic [WAY_W-1:0] victim;
  logic victim_valid;
  cost_t [NUM_WAYS-1:0] cost_after;
  logic [LFSR_W-1:0] lfsr;
  logic [WAY_IDX_W-1:0] victim_index;

  // Drop the ways with uncorrectable tags, as stage D does
  assign valid = row_valid & ~uncorrectable;

  // Sort the row as stage C does. When the pipeline reports the sort usable, stage C saw the
  // same row, mask and ways on, before the tag check removed any way.
  bw_repl_eligible #(
      .NUM_WAYS(NUM_WAYS)
  ) u_stage_c (
      .valid           (row_valid),
      .pending         (pending),
      .mask            (mask),
      .on              (on),
      .cost            (cost),
      .eligible        (sort_eligible),
      .eligible_invalid(sort_invalid),
      .candidates      (sort_candidates),
      .minimum         (sort_minimum),
      .decrement       (sort_decrement)
  );

  // Offer any stale sort when it is not usable
  assign early_eligible = early_ok ? sort_eligible : stale_eligible;
  assign early_invalid = early_ok ? sort_invalid : stale_invalid;
  assign early_candidates = early_ok ? sort_candidates : stale_candidates;
  assign early_minimum = early_ok ? sort_minimum : stale_minimum;
  assign early_decrement = early_ok ? sort_decrement : stale_decrement;

  bw_repl #(
      .NUM_WAYS(NUM_WAYS)
  ) u_repl (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid           (valid),
      .pending         (pending),
      .mask            (mask),
      .on              (on),
      .cost            (cost),
      .early_ok        (early_ok),
      .early_eligible  (early_eligible),
      .early_invalid   (early_invalid),
      .early_candidates(early_candidates),
      .early_minimum   (early_minimum),
      .early_decrement (early_decrement),
      .advance         (advance),
      .found           (found),
      .victim          (victim),
      .victim_valid    (victim_valid),
      .cost_after      (cost_after),
      .lfsr            (lfsr)
  );

  assign victim_index = victim[WAY_IDX_W-1:0];

  // Choose again from the row of stage D alone
  logic late_found;
  logic [WAY_W-1:0] late_victim;
  logic late_victim_valid;
  cost_t [NUM_WAYS-1:0] late_cost_after;
  logic [LFSR_W-1:0] late_lfsr;

  bw_repl #(
      .NUM_WAYS(NUM_WAYS)
  ) u_late (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid           (valid),
      .pending         (pending),
      .mask            (mask),
      .on              (on),
      .cost            (cost),
      .early_ok        (1'b0),
      .early_eligible  (stale_eligible),
      .early_invalid   (stale_invalid),
      .early_candidates(stale_candidates),
      .early_minimum   (stale_minimum),
      .early_decrement (stale_decrement),
      .advance         (advance),
      .found           (late_found),
      .victim          (late_victim),
      .victim_valid    (late_victim_valid),
      .cost_after      (late_cost_after),
      .lfsr            (late_lfsr)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Keep a way that is on in the mask, as the register block's refusals do
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume ((mask & on) != '0);
  end

  // Properties
  always_comb begin
    if (started_q && rst_n) begin
      a_found : assert (found == |(mask & on & ~pending));
      if (found) begin
        a_victim_legal : assert (32'(victim) < NUM_WAYS && mask[victim_index] &&
                                 !pending[victim_index]);
        a_victim_on : assert (on[victim_index]);
        a_victim_valid : assert (victim_valid == valid[victim_index]);
      end
      a_early_same : assert (found == late_found && victim == late_victim &&
                             victim_valid == late_victim_valid && cost_after == late_cost_after &&
                             lfsr == late_lfsr);
    end
  end

endmodule
