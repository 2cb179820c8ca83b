// Cost learning cover points

module bw_cost_cover
  import bw_pkg::*;
#(
    parameter int unsigned NUM_PARTS = 16,
    parameter int unsigned CTRL_W = NUM_PARTS > 1 ? $clog2(NUM_PARTS) : 1
) (
    input logic   clk,
    input logic   rst_n,
    input logic   commit_valid,
    input fill_kind_e commit_kind,
    input count_t commit_snapshot,
    input count_t commit_now,
    input logic   period_end,
    input logic   train_valid,
    input logic   train_high,
    input logic   thresh_scope,
    input logic   thresh_restart,
    input logic   period_last,
    input logic [CTRL_W-1:0] fill_index,
    input logic [CTRL_W-1:0] end_ctrl,
    input logic   closing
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

  // Train on a fill whose issued count wrapped while it was missing
  c_issued_count_wraps_during_miss :
  cover property (@(posedge clk) disable iff (checks_off)
      commit_valid && commit_kind == FK_TRAIN && commit_now < commit_snapshot);

  // End a period in the cycle a high-cost fill updates the count
  c_period_end_with_high_cost_fill :
  cover property (@(posedge clk) disable iff (checks_off) period_end && train_valid && train_high);

  // Train a controller other than 0 in partition scope
  c_thresh_partition_controller :
  cover property (@(posedge clk) disable iff (checks_off)
      train_valid && thresh_scope && fill_index != '0);

  // End the periods of two controllers in adjacent cycles
  c_thresh_adjacent_period_ends :
  cover property (@(posedge clk) disable iff (checks_off)
      period_end && period_last && fill_index != end_ctrl);

  // Commit a trained fill in the cycle a scope write restarts the controllers
  c_thresh_restart_with_fill :
  cover property (@(posedge clk) disable iff (checks_off) thresh_restart && train_valid);

  // Drop a period end whose last miss committed one or two cycles before a restart
  c_thresh_restart_drops_step :
  cover property (@(posedge clk) disable iff (checks_off) thresh_restart && period_end);

  c_thresh_restart_drops_average :
  cover property (@(posedge clk) disable iff (checks_off) thresh_restart && closing);

endmodule

bind bw_cost bw_cost_cover #(
    .NUM_PARTS(NUM_PARTS)
) u_bw_cost_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .commit_valid   (cls.commit_valid),
    .commit_kind    (cls.commit.kind),
    .commit_snapshot(cls.commit.snapshot),
    .commit_now     (cls.commit.now),
    .period_end     (u_period.end_q),
    .train_valid    (u_period.train_valid),
    .train_high     (u_period.train_high),
    .thresh_scope   (cfg.thresh_scope),
    .thresh_restart (cfg.thresh_restart),
    .period_last    (u_period.period_last),
    .fill_index     (u_period.fill_index),
    .end_ctrl       (u_period.end_ctrl_q),
    .closing        (u_period.closing_q)
);
