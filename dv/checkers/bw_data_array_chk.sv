// Data array checker

module bw_data_array_chk #(
    parameter int unsigned NUM_SETS = 2048,
    parameter int unsigned NUM_WAYS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic req,
    input logic write,
    input logic [15:0] set,
    input logic [bw_pkg::WAY_W-1:0] way,
    input bw_pkg::word_mask_t word_en,
    input bw_pkg::word_mask_t corrected,
    input bw_pkg::word_mask_t uncorrectable,
    input logic [bw_pkg::WORDS-1:0][bw_pkg::WORD_CHECK_W-1:0] syndrome
);

  import bw_pkg::*;

  // Stay silent until the first reset, because simulation may start from random state
  logic reset_seen = 1'b0;
  logic checks_off;

  assign checks_off = !rst_n || !reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic read_seen_q;

  // Note the first read, before which the outputs are undefined
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_seen_q <= 1'b0;
    end else if (req && !write) begin
      read_seen_q <= 1'b1;
    end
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

  // Decode results
  a_error_exclusive :
  assert property (@(posedge clk) disable iff (checks_off)
      read_seen_q |-> (corrected & uncorrectable) == '0);

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    a_clean_word :
    assert property (@(posedge clk) disable iff (checks_off)
        read_seen_q && syndrome[word] == '0 |-> !corrected[word] && !uncorrectable[word]);

    a_flagged_word :
    assert property (@(posedge clk) disable iff (checks_off)
        read_seen_q && syndrome[word] != '0 |-> corrected[word] || uncorrectable[word]);
  end

endmodule

bind bw_data_array bw_data_array_chk #(
    .NUM_SETS(NUM_SETS),
    .NUM_WAYS(NUM_WAYS)
) u_bw_data_array_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req          (data.req),
    .write        (data.write),
    .set          (data.set),
    .way          (data.way),
    .word_en      (data.word_en),
    .corrected    (data.corrected),
    .uncorrectable(data.uncorrectable),
    .syndrome     (data.syndrome)
);
