// Data array checker

module bw_data_array_chk #(
    parameter int unsigned NUM_SETS = 2048,
    parameter int unsigned NUM_WAYS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_WAYS-1:0] shutdown,
    input logic req,
    input logic write,
    input logic [15:0] set,
    input logic [bw_pkg::WAY_W-1:0] way,
    input bw_pkg::word_mask_t word_en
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

  // Accesses
  a_req_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(req));

  a_access_known :
  assert property (@(posedge clk) disable iff (checks_off) req |-> !$isunknown(
      {write, set, way}
  ) && (!write || !$isunknown(
      word_en
  )));

  a_access_range :
  assert property (@(posedge clk) disable iff (checks_off)
      req |-> 32'(set) < NUM_SETS && 32'(way) < NUM_WAYS);

  a_write_words :
  assert property (@(posedge clk) disable iff (checks_off) req && write |-> word_en != '0);

  // A way whose RAM is shut down takes no access
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    a_no_access_in_shutdown :
    assert property (@(posedge clk) disable iff (checks_off)
        req && way == WAY_W'(w) |-> !shutdown[w]);
  end

endmodule

bind bw_data_array bw_data_array_chk #(
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS)
) u_bw_data_array_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .shutdown(shutdown),
    .req     (data.req),
    .write   (data.write),
    .set     (data.set),
    .way     (data.way),
    .word_en (data.word_en)
);
