// Threshold controller proof harness

module bw_cost_period_fv
  import bw_pkg::*;
#(
    parameter int unsigned NUM_PARTS = 3
) (
    input logic clk,
    input logic rst_n,
    input policy_mode_e mode,
    input logic thresh_load,
    input count_t thresh_init,
    input count_t thresh_lo,
    input count_t thresh_hi,
    input count_t band_lo,
    input count_t band_hi,
    input logic [PERIOD_LOG2_W-1:0] period_log2,
    input count_t tolerance,
    input logic thresh_scope,
    input logic thresh_restart,
    input logic [PART_W-1:0] thresh_select,
    input logic [PART_W-1:0] fill_part,
    input logic train_valid,
    input logic train_high,
    input count_t train_delta
);

  localparam int unsigned CTRL_W = NUM_PARTS > 1 ? $clog2(NUM_PARTS) : 1;
  localparam int unsigned AVG_W = ISSUED_SUM_W - PERIOD_LOG2_MIN;
  localparam int unsigned PERIOD_COUNT_W = PERIOD_LOG2_MAX + 1;

  cfg_t cfg;
  count_t threshold_base;
  logic fill_cs_on;
  count_t thresh;
  logic cs_on;

  // Drive the settings freely, the way masks and map are not read
  always_comb begin
    cfg = '0;
    cfg.mode = mode;
    cfg.thresh_load = thresh_load;
    cfg.thresh_init = thresh_init;
    cfg.thresh_lo = thresh_lo;
    cfg.thresh_hi = thresh_hi;
    cfg.band_lo = band_lo;
    cfg.band_hi = band_hi;
    cfg.period_log2 = period_log2;
    cfg.tolerance = tolerance;
    cfg.thresh_scope = thresh_scope;
    cfg.thresh_restart = thresh_restart;
    cfg.thresh_select = thresh_select;
  end

  bw_cost_period #(
      .NUM_PARTS(NUM_PARTS)
  ) u_period (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .fill_scope    (thresh_scope),
      .fill_part     (fill_part),
      .train_valid   (train_valid),
      .train_high    (train_high),
      .train_delta   (train_delta),
      .threshold_base(threshold_base),
      .fill_cs_on    (fill_cs_on),
      .thresh        (thresh),
      .cs_on         (cs_on)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Keep the last cycle's settings and controller state
  logic past_valid_q;
  logic past_quiet_q;
  logic past_restart_q;
  logic past_scope_q;
  count_t past_init_q;
  count_t [NUM_PARTS-1:0] past_threshold_q;
  logic [NUM_PARTS-1:0] past_auto_on_q;
  logic [NUM_PARTS-1:0][AVG_W-1:0] past_average_q;
  logic [NUM_PARTS-1:0][ISSUED_SUM_W-1:0] past_sum_q;
  logic [NUM_PARTS-1:0][PERIOD_COUNT_W-1:0] past_count_q;
  logic [NUM_PARTS-1:0][PERIOD_COUNT_W-1:0] past_high_q;

  always_ff @(posedge clk) begin
    past_valid_q <= started_q && rst_n;
    past_quiet_q <= !thresh_scope && !thresh_restart && !thresh_load;
    past_restart_q <= thresh_restart;
    past_scope_q <= thresh_scope;
    past_init_q <= thresh_init;
    past_threshold_q <= u_period.threshold_q;
    past_auto_on_q <= u_period.auto_on_q;
    past_average_q <= u_period.old_average_q;
    past_sum_q <= u_period.sum_q;
    past_count_q <= u_period.period_count_q;
    past_high_q <= u_period.high_count_q;
  end

  // Environment: the register block refuses a select, a partition and a period outside their
  // ranges and the reserved mode, and the cost unit gives the scope of the commit cycle
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (32'(thresh_select) < NUM_PARTS);
    assume (32'(fill_part) < NUM_PARTS);
    assume (32'(period_log2) >= PERIOD_LOG2_MIN && 32'(period_log2) <= PERIOD_LOG2_MAX);
    assume (mode != policy_mode_e'(2'd3));
    if (past_valid_q && thresh_scope != past_scope_q) begin
      assume (thresh_restart);
    end
  end

  // Live threshold of each controller as a fill of its partition would use it
  count_t [NUM_PARTS-1:0] live;

  always_comb begin
    for (int unsigned i = 0; i < NUM_PARTS; i++) begin
      live[i] = u_period.init_bypass ? thresh_init : u_period.threshold_q[i];
      if (live[i] < thresh_lo) begin
        live[i] = thresh_lo;
      end
      if (live[i] > thresh_hi) begin
        live[i] = thresh_hi;
      end
    end
  end

  // Properties
  logic limits_ordered;
  logic end_limits_ordered;

  assign limits_ordered = thresh_lo <= thresh_hi;
  assign end_limits_ordered = u_period.limit_lo_end_q <= u_period.limit_hi_end_q;

  always_comb begin
    if (started_q && rst_n) begin
      if (limits_ordered) begin
        a_fill_live : assert (u_period.fill_thresh >= thresh_lo &&
                              u_period.fill_thresh <= thresh_hi);
        a_read_live : assert (thresh >= thresh_lo && thresh <= thresh_hi);
      end
      if (thresh_scope && fill_part == thresh_select) begin
        a_read_is_fill : assert (thresh == u_period.fill_thresh && cs_on == fill_cs_on);
      end
      if (end_limits_ordered) begin
        a_end_live : assert (u_period.live_end_q >= u_period.limit_lo_end_q &&
                             u_period.live_end_q <= u_period.limit_hi_end_q);
      end
      if (u_period.end_q && end_limits_ordered) begin
        a_step_live : assert (u_period.stepped >= u_period.limit_lo_end_q &&
                              u_period.stepped <= u_period.limit_hi_end_q);
      end
      if (u_period.end_q) begin
        a_end_index : assert (32'(u_period.end_ctrl_q) < NUM_PARTS);
      end
      if (u_period.closing_q) begin
        a_closing_index : assert (32'(u_period.closing_ctrl_q) < NUM_PARTS);
      end
      a_delta_index : assert (32'(u_period.delta_ctrl_q) < NUM_PARTS);
      if (past_valid_q && past_restart_q) begin
        a_restart_drops_ends : assert (!u_period.end_q && !u_period.closing_q);
      end
    end
  end

  for (genvar i = 0; i < NUM_PARTS; i++) begin : g_controller
    always_comb begin
      if (started_q && rst_n && limits_ordered) begin
        a_live : assert (live[i] >= thresh_lo && live[i] <= thresh_hi);
      end
      if (started_q && rst_n && past_valid_q && past_restart_q) begin
        a_restart_state : assert (u_period.threshold_q[i] == past_init_q &&
                                  u_period.auto_on_q[i] && u_period.old_average_q[i] == '0 &&
                                  u_period.sum_q[i] == '0 && u_period.period_count_q[i] <= 1);
      end
      if (started_q && rst_n && past_valid_q && past_quiet_q && i > 0) begin
        a_slice_quiet : assert (u_period.threshold_q[i] == past_threshold_q[i] &&
                                u_period.auto_on_q[i] == past_auto_on_q[i] &&
                                u_period.old_average_q[i] == past_average_q[i] &&
                                u_period.sum_q[i] == past_sum_q[i] &&
                                u_period.period_count_q[i] == past_count_q[i] &&
                                u_period.high_count_q[i] == past_high_q[i]);
      end
    end
  end

  // The same live threshold as a clocked property, sampled at the edge
  a_fill_live_clocked :
  assert property (@(posedge clk) !(started_q && rst_n && limits_ordered) ||
                   (u_period.fill_thresh >= thresh_lo && u_period.fill_thresh <= thresh_hi));

  a_read_live_clocked :
  assert property (@(posedge clk) !(started_q && rst_n && limits_ordered) ||
                   (thresh >= thresh_lo && thresh <= thresh_hi));

  logic unused_outputs;
  assign unused_outputs = ^{threshold_base, CTRL_W};

endmodule
