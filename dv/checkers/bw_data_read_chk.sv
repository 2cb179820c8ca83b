// Read correction checker

module bw_data_read_chk (
    input logic clk,
    input logic rst_n,
    input logic read,
    input bw_pkg::word_mask_t corrected,
    input bw_pkg::word_mask_t uncorrectable,
    input logic [bw_pkg::WORDS-1:0][bw_pkg::WORD_CHECK_W-1:0] syndrome
);

  import bw_pkg::*;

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

  // Decode results of an op that read the array
  a_error_exclusive :
  assert property (@(posedge clk) disable iff (checks_off) read |-> (corrected & uncorrectable) == '0);

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    a_clean_word :
    assert property (@(posedge clk) disable iff (checks_off)
        read && syndrome[word] == '0 |-> !corrected[word] && !uncorrectable[word]);

    a_flagged_word :
    assert property (@(posedge clk) disable iff (checks_off)
        read && syndrome[word] != '0 |-> corrected[word] || uncorrectable[word]);
  end

endmodule

bind bw_tag_pipe_back bw_data_read_chk u_bw_data_read_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .read         (o_valid && o_res.data_read),
    .corrected    (o_corrected),
    .uncorrectable(o_uncorrectable),
    .syndrome     (o_syndrome)
);
