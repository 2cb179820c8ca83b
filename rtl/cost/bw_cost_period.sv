// Cost learning period and threshold controllers

module bw_cost_period
  import bw_pkg::*;
#(
    parameter int unsigned NUM_PARTS = 16
) (
    input  logic              clk,
    input  logic              rst_n,
    input  cfg_t              cfg,
    input  logic              fill_scope,
    input  logic [PART_W-1:0] fill_part,
    input  logic              train_valid,
    input  logic              train_high,
    input  count_t            train_delta,
    output count_t            threshold_base,
    output logic              fill_cs_on,
    output count_t            thresh,
    output logic              cs_on
);

  localparam int unsigned CTRL_W = NUM_PARTS > 1 ? $clog2(NUM_PARTS) : 1;
  localparam int unsigned PERIOD_COUNT_W = PERIOD_LOG2_MAX + 1;
  localparam int unsigned AVG_W = ISSUED_SUM_W - PERIOD_LOG2_MIN;
  localparam int unsigned BOUND_W = ISSUED_SUM_W + 1;
  localparam int unsigned SHIFTED_W = AVG_W + 1 + PERIOD_LOG2_MAX;
  localparam int unsigned CHECK_W = ISSUED_SUM_W + 2;
  localparam int unsigned STEP_W = CNT_W + 1;
  localparam logic [BOUND_W-1:0] BOUND_SATURATED = BOUND_W'(1) << ISSUED_SUM_W;

  typedef logic [PERIOD_COUNT_W-1:0] period_count_t;
  typedef logic [CTRL_W-1:0] ctrl_t;

  // Keep each controller's threshold and on/off state
  count_t        [NUM_PARTS-1:0]                    threshold_q;
  logic          [NUM_PARTS-1:0]                    auto_on_q;
  logic          [NUM_PARTS-1:0][        AVG_W-1:0] old_average_q;

  // Accumulate each controller's period
  period_count_t [NUM_PARTS-1:0]                    period_count_q;
  period_count_t [NUM_PARTS-1:0]                    high_count_q;
  logic          [NUM_PARTS-1:0][ ISSUED_SUM_W-1:0] sum_q;
  count_t                                           delta_q;
  ctrl_t                                            delta_ctrl_q;
  logic          [ ISSUED_SUM_W-1:0]                sum_next;

  // Carry a period end through two cycles with its controller
  logic                                             period_last;
  logic                                             end_q;
  ctrl_t                                            end_ctrl_q;
  logic                                             closing_q;
  ctrl_t                                            closing_ctrl_q;
  logic          [ ISSUED_SUM_W-1:0]                closing_sum_q;
  logic          [PERIOD_LOG2_W-1:0]                closing_log2_q;
  count_t                                           live_end_q;
  count_t                                           limit_lo_end_q;
  count_t                                           limit_hi_end_q;
  count_t                                           band_lo_end_q;
  count_t                                           band_hi_end_q;
  logic          [PERIOD_LOG2_W-1:0]                period_log2_end_q;

  // Hold the average window of the last fill's controller in sum units
  logic          [      BOUND_W-1:0]                lower_bound_q;
  logic          [      BOUND_W-1:0]                upper_bound_q;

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
  assign unused_cfg = ^{cfg.qdepth_weight, cfg.io_high, cfg.stash_en, cfg.way_mask, cfg.part_map};

  // Leave the partition bits above the controller index, which the partition map keeps zero
  logic unused_part;
  assign unused_part = ^fill_part;

  // Index the controllers by the fill's partition and by THRESH_SELECT
  // Each per-controller value is read at these indices alone, and the scope then picks that
  // value or controller 0's.
  ctrl_t part_index;
  ctrl_t select_index;
  ctrl_t fill_index;

  assign part_index = ctrl_t'(fill_part);
  assign select_index = ctrl_t'(cfg.thresh_select);
  assign fill_index = fill_scope ? part_index : '0;

  // Apply a restart or a pending THRESH_INIT load ahead of the register
  logic init_bypass;
  count_t part_stored;
  count_t fill_stored;

  assign init_bypass = cfg.thresh_restart || cfg.thresh_load;

  assign part_stored = 32'(part_index) < NUM_PARTS ? threshold_q[part_index] : '0;
  assign fill_stored = fill_scope ? part_stored : threshold_q[0];
  assign threshold_base = init_bypass ? cfg.thresh_init : fill_stored;

  // Select the effective on/off state, a restart turns the automatic state on
  logic fill_auto_on;
  logic read_auto_on;

  assign fill_auto_on = cfg.thresh_restart ||
      (fill_scope ? 32'(part_index) < NUM_PARTS && auto_on_q[part_index] : auto_on_q[0]);
  assign read_auto_on = cfg.thresh_restart ||
      (cfg.thresh_scope ? 32'(select_index) < NUM_PARTS && auto_on_q[select_index] : auto_on_q[0]);

  always_comb begin
    case (cfg.mode)
      MODE_FORCE_ON: begin
        fill_cs_on = 1'b1;
        cs_on = 1'b1;
      end
      MODE_FORCE_OFF: begin
        fill_cs_on = 1'b0;
        cs_on = 1'b0;
      end
      default: begin
        fill_cs_on = fill_auto_on;
        cs_on = read_auto_on;
      end
    endcase
  end

  // Clamp into the limits every cycle
  count_t fill_thresh;
  count_t select_stored;
  count_t read_stored;
  count_t read_base;

  assign select_stored = 32'(select_index) < NUM_PARTS ? threshold_q[select_index] : '0;
  assign read_stored = cfg.thresh_scope ? select_stored : threshold_q[0];
  assign read_base = init_bypass ? cfg.thresh_init : read_stored;

  always_comb begin
    fill_thresh = threshold_base;
    if (fill_thresh < cfg.thresh_lo) begin
      fill_thresh = cfg.thresh_lo;
    end
    if (fill_thresh > cfg.thresh_hi) begin
      fill_thresh = cfg.thresh_hi;
    end
  end

  always_comb begin
    thresh = read_base;
    if (thresh < cfg.thresh_lo) begin
      thresh = cfg.thresh_lo;
    end
    if (thresh > cfg.thresh_hi) begin
      thresh = cfg.thresh_hi;
    end
  end

  // Detect the fill that closes its controller's period
  // A restart clears every count, so the first fill after it never closes a period.
  logic fill_ending;
  period_count_t part_count;
  period_count_t part_high;
  period_count_t fill_count;
  period_count_t fill_high;
  period_count_t fill_count_next;
  period_count_t fill_high_next;

  assign fill_ending = end_q && end_ctrl_q == fill_index;
  assign part_count = 32'(part_index) < NUM_PARTS ? period_count_q[part_index] : '0;
  assign part_high = 32'(part_index) < NUM_PARTS ? high_count_q[part_index] : '0;
  assign fill_count = fill_scope ? part_count : period_count_q[0];
  assign fill_high = fill_scope ? part_high : high_count_q[0];
  assign fill_count_next = fill_count + 1'b1;
  assign fill_high_next = fill_high + 1'b1;
  assign period_last = train_valid && !fill_ending && !cfg.thresh_restart &&
      fill_count >= (period_count_t'(1) << cfg.period_log2) - period_count_t'(1);

  // Count trained fills, new period from the cycle after the last one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_count_q <= '0;
      high_count_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_PARTS; i++) begin
        if (cfg.thresh_restart || (end_q && end_ctrl_q == ctrl_t'(i))) begin
          period_count_q[i] <= period_count_t'(train_valid && fill_index == ctrl_t'(i));
          high_count_q[i] <= period_count_t'(train_valid && train_high && fill_index == ctrl_t'(i));
        end else if (train_valid && fill_index == ctrl_t'(i)) begin
          period_count_q[i] <= fill_count_next;
          if (train_high) begin
            high_count_q[i] <= fill_high_next;
          end
        end
      end
    end
  end

  // Sum issued counts one cycle behind the commit
  logic [ISSUED_SUM_W-1:0] delta_sum;

  assign delta_sum = 32'(delta_ctrl_q) < NUM_PARTS ? sum_q[delta_ctrl_q] : '0;
  assign sum_next = delta_sum + ISSUED_SUM_W'(delta_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delta_q      <= '0;
      delta_ctrl_q <= '0;
      sum_q        <= '0;
    end else begin
      delta_q      <= train_valid ? train_delta : '0;
      delta_ctrl_q <= fill_index;
      for (int unsigned i = 0; i < NUM_PARTS; i++) begin
        if (cfg.thresh_restart || (end_q && end_ctrl_q == ctrl_t'(i))) begin
          sum_q[i] <= '0;
        end else if (delta_ctrl_q == ctrl_t'(i)) begin
          sum_q[i] <= sum_next;
        end
      end
    end
  end

  // Capture the step inputs in the commit cycle of the last fill
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_q             <= 1'b0;
      end_ctrl_q        <= '0;
      live_end_q        <= '0;
      limit_lo_end_q    <= '0;
      limit_hi_end_q    <= '0;
      band_lo_end_q     <= '0;
      band_hi_end_q     <= '0;
      period_log2_end_q <= PERIOD_LOG2_RESET;
    end else begin
      end_q <= period_last;
      if (period_last) begin
        end_ctrl_q        <= fill_index;
        live_end_q        <= fill_thresh;
        limit_lo_end_q    <= cfg.thresh_lo;
        limit_hi_end_q    <= cfg.thresh_hi;
        band_lo_end_q     <= cfg.band_lo;
        band_hi_end_q     <= cfg.band_hi;
        period_log2_end_q <= cfg.period_log2;
      end
    end
  end

  // Step the threshold one bit wider and clamp it
  logic          [STEP_W-1:0] step_up;
  count_t                     up_value;
  count_t                     down_value;
  count_t                     stepped;
  period_count_t              end_high;

  assign end_high = 32'(end_ctrl_q) < NUM_PARTS ? high_count_q[end_ctrl_q] : '0;
  assign step_up = STEP_W'(live_end_q) + STEP_W'(THRESH_STEP);
  assign up_value = step_up > STEP_W'(limit_hi_end_q) ? limit_hi_end_q : CNT_W'(step_up);
  assign down_value = STEP_W'(live_end_q) < STEP_W'(limit_lo_end_q) + STEP_W'(THRESH_STEP) ?
      limit_lo_end_q : live_end_q - CNT_W'(THRESH_STEP);

  always_comb begin
    if (end_high < period_count_t'(band_lo_end_q)) begin
      stepped = up_value;
    end else if (end_high > period_count_t'(band_hi_end_q)) begin
      stepped = down_value;
    end else begin
      stepped = live_end_q;
    end
  end

  // Store the step, a load or restart in the same cycle wins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      threshold_q <= {NUM_PARTS{THRESH_RESET}};
    end else if (init_bypass) begin
      threshold_q <= {NUM_PARTS{cfg.thresh_init}};
    end else begin
      for (int unsigned i = 0; i < NUM_PARTS; i++) begin
        if (end_q && end_ctrl_q == ctrl_t'(i)) begin
          threshold_q[i] <= stepped;
        end
      end
    end
  end

  // Turn the fill controller's average window into sum bounds ahead of its period end
  logic [AVG_W-1:0] part_average;
  logic [AVG_W-1:0] fill_average;
  logic [AVG_W:0] lower_average;
  logic [AVG_W:0] upper_average;

  assign part_average = 32'(part_index) < NUM_PARTS ? old_average_q[part_index] : '0;
  assign fill_average = fill_scope ? part_average : old_average_q[0];

  always_comb begin
    lower_average = {1'b0, fill_average} - (AVG_W + 1)'(cfg.tolerance);
    if (lower_average[AVG_W]) begin
      lower_average = '0;
    end
    upper_average = {1'b0, fill_average} + (AVG_W + 1)'(cfg.tolerance) + 1'b1;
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
      CHECK_W'(delta_sum), CHECK_W'(delta_q), CHECK_W'(lower_bound_q)
  );
  assign below_upper = difference_negative(
      CHECK_W'(delta_sum), CHECK_W'(delta_q), CHECK_W'(upper_bound_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      auto_on_q <= '1;
    end else if (cfg.thresh_restart) begin
      auto_on_q <= '1;
    end else begin
      for (int unsigned i = 0; i < NUM_PARTS; i++) begin
        if (end_q && end_ctrl_q == ctrl_t'(i)) begin
          auto_on_q[i] <= !below_window && below_upper;
        end
      end
    end
  end

  // Keep this period's average for the controller's next comparison
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closing_q      <= 1'b0;
      closing_ctrl_q <= '0;
      closing_sum_q  <= '0;
      closing_log2_q <= PERIOD_LOG2_RESET;
      old_average_q  <= '0;
    end else begin
      closing_q <= end_q && !cfg.thresh_restart;
      if (end_q) begin
        closing_ctrl_q <= end_ctrl_q;
        closing_sum_q  <= sum_next;
        closing_log2_q <= period_log2_end_q;
      end
      for (int unsigned i = 0; i < NUM_PARTS; i++) begin
        if (cfg.thresh_restart) begin
          old_average_q[i] <= '0;
        end else if (closing_q && closing_ctrl_q == ctrl_t'(i)) begin
          old_average_q[i] <= AVG_W'(closing_sum_q >> closing_log2_q);
        end
      end
    end
  end

endmodule
