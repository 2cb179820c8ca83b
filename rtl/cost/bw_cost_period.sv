// Cost learning period and threshold

module bw_cost_period
  import bw_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  cfg_t   cfg,
    input  logic   train_valid,
    input  logic   train_high,
    input  count_t train_delta,
    output count_t threshold_base,
    output count_t thresh,
    output logic   cs_on
);

  localparam int unsigned PERIOD_COUNT_W = PERIOD_LOG2_MAX + 1;
  localparam int unsigned AVG_W = ISSUED_SUM_W - PERIOD_LOG2_MIN;
  localparam int unsigned BOUND_W = ISSUED_SUM_W + 1;
  localparam int unsigned SHIFTED_W = AVG_W + 1 + PERIOD_LOG2_MAX;
  localparam int unsigned CHECK_W = ISSUED_SUM_W + 2;
  localparam int unsigned STEP_W = CNT_W + 1;
  localparam logic [BOUND_W-1:0] BOUND_SATURATED = BOUND_W'(1) << ISSUED_SUM_W;

  typedef logic [PERIOD_COUNT_W-1:0] period_count_t;

  // Keep the threshold and on/off state
  count_t                            threshold_q;
  logic                              auto_on_q;
  logic          [        AVG_W-1:0] old_average_q;

  // Accumulate the period
  period_count_t                     period_count_q;
  period_count_t                     high_count_q;
  logic          [ ISSUED_SUM_W-1:0] sum_q;
  count_t                            delta_q;
  logic          [ ISSUED_SUM_W-1:0] sum_next;

  // Carry the period end through two cycles
  logic                              period_last;
  logic                              end_q;
  logic                              closing_q;
  logic          [ ISSUED_SUM_W-1:0] closing_sum_q;
  count_t                            live_end_q;
  count_t                            limit_lo_end_q;
  count_t                            limit_hi_end_q;
  count_t                            band_lo_end_q;
  count_t                            band_hi_end_q;
  logic          [PERIOD_LOG2_W-1:0] period_log2_end_q;

  // Hold the average window in sum units
  logic          [      BOUND_W-1:0] lower_bound_q;
  logic          [      BOUND_W-1:0] upper_bound_q;

  // Saturate a shifted bound to one past the largest sum
  function automatic logic [BOUND_W-1:0] saturate_bound(logic [SHIFTED_W-1:0] value);
    if (value >= SHIFTED_W'(BOUND_SATURATED)) begin
      return BOUND_SATURATED;
    end
    return BOUND_W'(value);
  endfunction

  // Sign of a + b - c, from a carry-save row and one carry chain
  function automatic logic difference_negative(logic [CHECK_W-1:0] a, logic [CHECK_W-1:0] b,
                                               logic [CHECK_W-1:0] c);
    logic [CHECK_W-1:0] sum_bits;
    logic [CHECK_W-1:0] carry_bits;
    logic [CHECK_W-1:0] total;
    sum_bits = a ^ b ^ ~c;
    carry_bits = ((a & b) | (a & ~c) | (b & ~c)) << 1;
    total = sum_bits + carry_bits + CHECK_W'(1);
    return total[CHECK_W-1];
  endfunction

  // Mark the fields this unit does not read
  logic unused_cfg;
  assign unused_cfg = ^{cfg.io_high, cfg.stash_en, cfg.way_mask, cfg.part_map};

  // Apply a pending THRESH_INIT load ahead of the register
  assign threshold_base = cfg.thresh_load ? cfg.thresh_init : threshold_q;

  // Clamp into the limits every cycle
  always_comb begin
    thresh = threshold_base;
    if (thresh < cfg.thresh_lo) begin
      thresh = cfg.thresh_lo;
    end
    if (thresh > cfg.thresh_hi) begin
      thresh = cfg.thresh_hi;
    end
  end

  // Select the effective on/off state
  always_comb begin
    case (cfg.mode)
      MODE_FORCE_ON:  cs_on = 1'b1;
      MODE_FORCE_OFF: cs_on = 1'b0;
      default:        cs_on = auto_on_q;
    endcase
  end

  // Detect the fill that closes the period
  assign period_last = train_valid && !end_q &&
      period_count_q >= (period_count_t'(1) << cfg.period_log2) - period_count_t'(1);

  // Count trained fills, new period from the cycle after the last one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_count_q <= '0;
      high_count_q   <= '0;
    end else if (end_q) begin
      period_count_q <= period_count_t'(train_valid);
      high_count_q   <= period_count_t'(train_valid && train_high);
    end else begin
      if (train_valid) begin
        period_count_q <= period_count_q + 1'b1;
      end
      if (train_valid && train_high) begin
        high_count_q <= high_count_q + 1'b1;
      end
    end
  end

  // Sum issued counts one cycle behind the commit
  assign sum_next = sum_q + ISSUED_SUM_W'(delta_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delta_q <= '0;
      sum_q   <= '0;
    end else begin
      delta_q <= train_valid ? train_delta : '0;
      sum_q   <= end_q ? '0 : sum_next;
    end
  end

  // Capture the step inputs in the commit cycle of the last fill
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_q             <= 1'b0;
      live_end_q        <= '0;
      limit_lo_end_q    <= '0;
      limit_hi_end_q    <= '0;
      band_lo_end_q     <= '0;
      band_hi_end_q     <= '0;
      period_log2_end_q <= PERIOD_LOG2_RESET;
    end else begin
      end_q <= period_last;
      if (period_last) begin
        live_end_q        <= thresh;
        limit_lo_end_q    <= cfg.thresh_lo;
        limit_hi_end_q    <= cfg.thresh_hi;
        band_lo_end_q     <= cfg.band_lo;
        band_hi_end_q     <= cfg.band_hi;
        period_log2_end_q <= cfg.period_log2;
      end
    end
  end

  // Step the threshold one bit wider and clamp it
  logic   [STEP_W-1:0] step_up;
  count_t              up_value;
  count_t              down_value;
  count_t              stepped;

  assign step_up = STEP_W'(live_end_q) + STEP_W'(THRESH_STEP);
  assign up_value = step_up > STEP_W'(limit_hi_end_q) ? limit_hi_end_q : CNT_W'(step_up);
  assign down_value = STEP_W'(live_end_q) < STEP_W'(limit_lo_end_q) + STEP_W'(THRESH_STEP) ?
      limit_lo_end_q : live_end_q - CNT_W'(THRESH_STEP);

  always_comb begin
    if (high_count_q < period_count_t'(band_lo_end_q)) begin
      stepped = up_value;
    end else if (high_count_q > period_count_t'(band_hi_end_q)) begin
      stepped = down_value;
    end else begin
      stepped = live_end_q;
    end
  end

  // Store the step, a load in the same cycle wins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      threshold_q <= THRESH_RESET;
    end else if (cfg.thresh_load) begin
      threshold_q <= cfg.thresh_init;
    end else if (end_q) begin
      threshold_q <= stepped;
    end
  end

  // Turn the average window into sum bounds ahead of the period end
  logic [AVG_W:0] lower_average;
  logic [AVG_W:0] upper_average;

  always_comb begin
    lower_average = {1'b0, old_average_q} - (AVG_W + 1)'(cfg.tolerance);
    if (lower_average[AVG_W]) begin
      lower_average = '0;
    end
    upper_average = {1'b0, old_average_q} + (AVG_W + 1)'(cfg.tolerance) + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lower_bound_q <= '0;
      upper_bound_q <= '0;
    end else begin
      lower_bound_q <= saturate_bound(SHIFTED_W'(lower_average) << cfg.period_log2);
      upper_bound_q <= saturate_bound(SHIFTED_W'(upper_average) << cfg.period_log2);
    end
  end

  // Compare the closing sum with the window
  logic below_window;
  logic below_upper;

  assign below_window = difference_negative(
      CHECK_W'(sum_q), CHECK_W'(delta_q), CHECK_W'(lower_bound_q)
  );
  assign below_upper = difference_negative(
      CHECK_W'(sum_q), CHECK_W'(delta_q), CHECK_W'(upper_bound_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      auto_on_q <= 1'b1;
    end else if (end_q) begin
      auto_on_q <= !below_window && below_upper;
    end
  end

  // Keep this period's average for the next comparison
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closing_q     <= 1'b0;
      closing_sum_q <= '0;
      old_average_q <= '0;
    end else begin
      closing_q <= end_q;
      if (end_q) begin
        closing_sum_q <= sum_next;
      end
      if (closing_q) begin
        old_average_q <= AVG_W'(closing_sum_q >> period_log2_end_q);
      end
    end
  end

endmodule
