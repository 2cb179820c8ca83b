// Cost learning checker

module bw_cost_chk
  import bw_pkg::*;
#(
    parameter int unsigned NUM_PARTS = 16,
    parameter int unsigned CTRL_W = NUM_PARTS > 1 ? $clog2(NUM_PARTS) : 1,
    parameter int unsigned AVG_W = ISSUED_SUM_W - PERIOD_LOG2_MIN,
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned QUEUE_COUNT_W = 3,
    parameter int unsigned PERIOD_COUNT_W = PERIOD_LOG2_MAX + 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input count_t                            thresh_lo,
    input count_t                            thresh_hi,
    input logic         [ PERIOD_LOG2_W-1:0] period_log2,
    input policy_mode_e                      mode,
    input count_t                            thresh_init,
    input logic                              thresh_load,
    input logic                              thresh_restart,
    input logic                              thresh_scope,
    input logic                              lookup_valid,
    input line_addr_t                        lookup_line,
    input logic                              commit_valid,
    input fill_kind_e                        commit_kind,
    input line_addr_t                        commit_line,
    input logic                              commit_stash,
    input logic         [        PART_W-1:0] commit_part,
    input count_t                            commit_delta,
    input count_t                            commit_weighted,
    input logic                              below_threshold,
    input cost_t                             commit_stash_cost,
    input cost_t                             cost,
    input logic                              init_done,
    input count_t                            thresh,
    input logic                              high_cost_fill,
    input logic         [ QUEUE_COUNT_W-1:0] queue_count,
    input logic                              head_pending,
    input logic                              cs_on,
    input logic                              fill_scope,
    input logic         [        PART_W-1:0] fill_part,
    input logic         [        CTRL_W-1:0] fill_index,
    input count_t                            fill_thresh,
    input logic                              fill_cs_on,
    input logic                              end_valid,
    input logic         [        CTRL_W-1:0] end_ctrl,
    input logic                              closing_valid,
    input logic         [        CTRL_W-1:0] closing_ctrl,
    input logic         [        CTRL_W-1:0] delta_ctrl,
    input count_t       [     NUM_PARTS-1:0] threshold,
    input logic         [     NUM_PARTS-1:0] auto_on,
    input logic         [     NUM_PARTS-1:0][AVG_W-1:0] old_average,
    input logic         [     NUM_PARTS-1:0][ISSUED_SUM_W-1:0] sum,
    input logic         [     NUM_PARTS-1:0][PERIOD_COUNT_W-1:0] period_count,
    input logic         [     NUM_PARTS-1:0][PERIOD_COUNT_W-1:0] high_count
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

  localparam int unsigned ORDER_DEPTH = 8;
  localparam logic [PERIOD_COUNT_W-1:0] PERIOD_COUNT_MAX = PERIOD_COUNT_W'(1) << PERIOD_LOG2_MAX;

  // Check the limits the register block guarantees
  a_limits_ordered :
  assert property (@(posedge clk) disable iff (checks_off) thresh_lo <= thresh_hi);

  a_period_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      32'(period_log2) >= PERIOD_LOG2_MIN && 32'(period_log2) <= PERIOD_LOG2_MAX);

  // Keep the readback and the fill's threshold within the limits
  a_thresh_within_limits :
  assert property (@(posedge clk) disable iff (checks_off)
      thresh_lo <= thresh_hi |-> thresh >= thresh_lo && thresh <= thresh_hi);

  a_fill_thresh_within_limits :
  assert property (@(posedge clk) disable iff (checks_off)
      thresh_lo <= thresh_hi |-> fill_thresh >= thresh_lo && fill_thresh <= thresh_hi);

  // Classify a trained fill by its weighted delta against its controller's live threshold
  a_class_against_live :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_valid && commit_kind == FK_TRAIN && thresh_lo <= thresh_hi |->
      below_threshold == (commit_weighted < fill_thresh));

  // Never weigh a delta upward
  a_weighted_within_delta :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_valid && commit_kind == FK_TRAIN |-> commit_weighted <= commit_delta);

  // Take the controller from the scope, and keep every index within the controllers
  a_fill_controller :
  assert property (@(posedge clk) disable iff (checks_off)
      fill_scope == thresh_scope && fill_part == commit_part);

  a_commit_part_in_range :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_valid |-> 32'(commit_part) < NUM_PARTS);

  a_fill_index_matches :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_valid |-> 32'(fill_index) == 32'(thresh_scope ? commit_part : '0));

  a_end_index_valid :
  assert property (@(posedge clk) disable iff (checks_off) end_valid |-> 32'(end_ctrl) < NUM_PARTS);

  a_closing_index_valid :
  assert property (@(posedge clk) disable iff (checks_off)
      closing_valid |-> 32'(closing_ctrl) < NUM_PARTS);

  a_delta_index_valid :
  assert property (@(posedge clk) disable iff (checks_off) 32'(delta_ctrl) < NUM_PARTS);

  // Never end one controller's period twice within the end pipeline
  a_end_pipeline_distinct :
  assert property (@(posedge clk) disable iff (checks_off)
      end_valid && closing_valid |-> end_ctrl != closing_ctrl);

  // Show controller 0 in slice scope, which every fill then uses
  a_slice_scope_readback :
  assert property (@(posedge clk) disable iff (checks_off)
      !thresh_scope |-> thresh == fill_thresh && cs_on == fill_cs_on);

  // Restart every controller and drop the period ends in flight
  a_restart_drops_ends :
  assert property (@(posedge clk) disable iff (checks_off)
      thresh_restart |=> !end_valid && !closing_valid);

  a_restart_cs_on :
  assert property (@(posedge clk) disable iff (checks_off)
      thresh_restart && mode == MODE_AUTO |-> fill_cs_on && cs_on);

  // Bound the period counters of every controller, and check each one's live threshold, restart,
  // load and quiet state in slice scope
  for (genvar i = 0; i < NUM_PARTS; i++) begin : g_controller
    count_t base;
    count_t live;

    assign base = thresh_load || thresh_restart ? thresh_init : threshold[i];
    assign live = base < thresh_lo ? thresh_lo : base > thresh_hi ? thresh_hi : base;

    a_live_thresh_within_limits :
    assert property (@(posedge clk) disable iff (checks_off)
        thresh_lo <= thresh_hi |-> live >= thresh_lo && live <= thresh_hi);

    a_period_count_range :
    assert property (@(posedge clk) disable iff (checks_off) period_count[i] <= PERIOD_COUNT_MAX);

    a_high_count_range :
    assert property (@(posedge clk) disable iff (checks_off) high_count[i] <= period_count[i]);

    a_restart_state :
    assert property (@(posedge clk) disable iff (checks_off)
        thresh_restart |=> threshold[i] == $past(thresh_init) && auto_on[i] &&
        old_average[i] == '0 && sum[i] == '0 &&
        period_count[i] <= PERIOD_COUNT_W'(1) && high_count[i] <= period_count[i]);

    a_load_state :
    assert property (@(posedge clk) disable iff (checks_off)
        thresh_load |=> threshold[i] == $past(thresh_init));

    if (i > 0) begin : g_other
      a_slice_scope_quiet :
      assert property (@(posedge clk) disable iff (checks_off)
          !thresh_scope && !thresh_restart && !thresh_load |=>
          $stable(threshold[i]) && $stable(auto_on[i]) && $stable(old_average[i]) &&
          $stable(sum[i]) && $stable(period_count[i]) && $stable(high_count[i]));
    end
  end

  // Refuse traffic during the reset walk
  a_no_lookup_before_init :
  assert property (@(posedge clk) disable iff (checks_off) lookup_valid |-> init_done);

  a_no_commit_before_init :
  assert property (@(posedge clk) disable iff (checks_off) commit_valid |-> init_done);

  // Match one commit to each lookup
  a_commit_has_lookup :
  assert property (@(posedge clk) disable iff (checks_off) commit_valid |-> queue_count != '0);

  a_lookup_fits :
  assert property (@(posedge clk) disable iff (checks_off)
      lookup_valid && !commit_valid |-> queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH));

  a_head_read_back :
  assert property (@(posedge clk) disable iff (checks_off) commit_valid |-> !head_pending);

  // Check commits in lookup order
  line_addr_t order_lines[ORDER_DEPTH];
  logic [$clog2(ORDER_DEPTH)-1:0] order_head;
  logic [$clog2(ORDER_DEPTH)-1:0] order_tail;
  logic [$clog2(ORDER_DEPTH):0] order_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head  <= '0;
      order_tail  <= '0;
      order_count <= '0;
    end else begin
      if (lookup_valid) begin
        order_lines[order_tail] <= lookup_line;
        order_tail <= order_tail + 1'b1;
      end
      if (commit_valid && order_count != '0) begin
        order_head <= order_head + 1'b1;
      end
      order_count <= order_count + ($clog2(
          ORDER_DEPTH
      ) + 1)'(lookup_valid) - ($clog2(
          ORDER_DEPTH
      ) + 1)'(commit_valid && order_count != '0);
    end
  end

  a_commit_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_valid && order_count != '0 |-> commit_line == order_lines[order_head]);

  // Hold the cost between commits
  a_cost_stable :
  assert property (@(posedge clk) disable iff (checks_off) !commit_valid |=> $stable(cost));

  // Raise the high-cost event only after a trained or I/O commit
  a_high_cost_after_commit :
  assert property (@(posedge clk) disable iff (checks_off) high_cost_fill |-> $past(
      commit_valid && (commit_kind == FK_TRAIN || commit_kind == FK_IO)
  ));

  // Give cost 1 while forced off
  a_cost_off :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_valid && !commit_stash && mode == MODE_FORCE_OFF |=> cost == 2'd1);

  // Give a stash fill its own cost and never train on it
  a_stash_cost :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_valid && commit_stash |=> cost == $past(commit_stash_cost));
  a_stash_lookup_only :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_valid && commit_stash |-> commit_kind == FK_LOOKUP);

endmodule

bind bw_cost bw_cost_chk #(
    .NUM_PARTS    (NUM_PARTS),
    .QUEUE_DEPTH  (QUEUE_DEPTH),
    .QUEUE_COUNT_W(QUEUE_COUNT_W)
) u_bw_cost_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .thresh_lo     (cfg.thresh_lo),
    .thresh_hi     (cfg.thresh_hi),
    .period_log2   (cfg.period_log2),
    .mode          (cfg.mode),
    .thresh_init   (cfg.thresh_init),
    .thresh_load   (cfg.thresh_load),
    .thresh_restart(cfg.thresh_restart),
    .thresh_scope  (cfg.thresh_scope),
    .lookup_valid  (lookup_valid_q),
    .lookup_line   (lookup_line_q),
    .commit_valid  (cls.commit_valid),
    .commit_kind   (cls.commit.kind),
    .commit_line   (cls.commit.line),
    .commit_stash  (cls.commit.stash),
    .commit_part   (cls.commit.part),
    .commit_delta  (delta),
    .commit_weighted(cls.commit.weighted),
    .below_threshold(below_threshold),
    .commit_stash_cost(cls.commit.stash_cost),
    .cost          (cls.cost),
    .init_done     (init_done),
    .thresh        (thresh),
    .high_cost_fill(high_cost_fill),
    .queue_count   (queue_count_q),
    .head_pending  (queue_q[0].pending),
    .cs_on         (cs_on),
    .fill_scope    (u_period.fill_scope),
    .fill_part     (u_period.fill_part),
    .fill_index    (u_period.fill_index),
    .fill_thresh   (u_period.fill_thresh),
    .fill_cs_on    (fill_cs_on),
    .end_valid     (u_period.end_q),
    .end_ctrl      (u_period.end_ctrl_q),
    .closing_valid (u_period.closing_q),
    .closing_ctrl  (u_period.closing_ctrl_q),
    .delta_ctrl    (u_period.delta_ctrl_q),
    .threshold     (u_period.threshold_q),
    .auto_on       (u_period.auto_on_q),
    .old_average   (u_period.old_average_q),
    .sum           (u_period.sum_q),
    .period_count  (u_period.period_count_q),
    .high_count    (u_period.high_count_q)
);
