// Memory master cover points

module bw_writeback_cover
  import bw_pkg::*;
#(
    parameter int unsigned NUM_MSHRS = 48
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ar_fire,
    input logic                  aw_fire,
    input logic                  read_done,
    input logic                  b_fire,
    input depth_t                in_flight,
    input logic [WB_ENTRIES-1:0] aw_sent,
    input weight_t               weight,
    input logic                  match_valid,
    input logic                  advance,
    input logic [WB_ENTRIES-1:0] release_entry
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

  // Meet a miss's AR handshake with an AW, a last R beat or a B
  c_qdepth_ar_with_aw :
  cover property (@(posedge clk) disable iff (checks_off) ar_fire && aw_fire);

  c_qdepth_ar_with_last_r :
  cover property (@(posedge clk) disable iff (checks_off) ar_fire && read_done);

  c_qdepth_ar_with_b :
  cover property (@(posedge clk) disable iff (checks_off) ar_fire && b_fire);

  // Send a read with a write-back in flight, and with every other entry in flight
  c_qdepth_write_in_depth :
  cover property (@(posedge clk) disable iff (checks_off) ar_fire && |aw_sent);

  c_qdepth_largest_depth :
  cover property (@(posedge clk) disable iff (checks_off)
      ar_fire && 32'(in_flight) == NUM_MSHRS - 1 + WB_ENTRIES);

  // Change the weight one cycle before, in and one cycle after a last R beat
  weight_t weight_q;
  logic weight_changed;
  logic weight_changed_q;
  logic read_done_q;

  assign weight_changed = weight != weight_q;

  always_ff @(posedge clk) begin
    weight_q <= weight;
    weight_changed_q <= weight_changed;
    read_done_q <= read_done;
  end

  c_qdepth_weight_before_last_r :
  cover property (@(posedge clk) disable iff (checks_off) read_done && weight_changed_q);

  c_qdepth_weight_at_last_r :
  cover property (@(posedge clk) disable iff (checks_off) read_done && weight_changed);

  c_qdepth_weight_after_last_r :
  cover property (@(posedge clk) disable iff (checks_off) read_done_q && weight_changed);


  // Free a drained entry while stages C and D are empty
  logic d_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else if (advance) begin
      d_valid_q <= match_valid;
    end
  end

  c_drained_free_while_idle :
  cover property (@(posedge clk) disable iff (checks_off)
      |release_entry && !match_valid && !d_valid_q);

endmodule

bind bw_writeback bw_writeback_cover #(
    .NUM_MSHRS(NUM_MSHRS)
) u_bw_writeback_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .ar_fire      (ar_fire),
    .aw_fire      (aw_fire),
    .read_done    (read_done),
    .b_fire       (b_fire),
    .in_flight    (in_flight_q),
    .aw_sent      (aw_sent_q),
    .weight       (weight),
    .match_valid  (pipe.match_valid),
    .advance      (pipe.advance),
    .release_entry(release_entry)
);
