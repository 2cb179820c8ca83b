// Tag pipeline fill weighting

module bw_tag_pipe_weigh
  import bw_pkg::*;
(
    input logic clk,
    input logic advance,

    // Fill event as stage A picks it
    input depth_t  fill_depth,
    input weight_t fill_weight,

    // Fill op in stage T
    input count_t t_now,
    input count_t t_snapshot,

    // Weighted delta of the fill op in stage D
    output count_t d_weighted
);

  // Hold the depth and weight beside the op in T
  depth_t  t_depth_q;
  weight_t t_weight_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      t_depth_q  <= fill_depth;
      t_weight_q <= fill_weight;
    end
  end

  // Form the discount and the delta in T
  discount_t c_discount_q;
  count_t c_delta_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      c_discount_q <= DISCOUNT_W'(t_depth_q) * DISCOUNT_W'(t_weight_q);
      c_delta_q <= t_now - t_snapshot;
    end
  end

  // Subtract in C, stopping at zero
  logic [CNT_W:0] difference;
  count_t d_weighted_q;

  assign difference = {1'b0, c_delta_q} - (CNT_W + 1)'(c_discount_q);

  always_ff @(posedge clk) begin
    if (advance) begin
      d_weighted_q <= difference[CNT_W] ? '0 : difference[CNT_W-1:0];
    end
  end

  assign d_weighted = d_weighted_q;

endmodule
