// Slice data array

module bw_data_array #(
    parameter int unsigned NUM_SETS = 2048,
    parameter int unsigned NUM_WAYS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_WAYS-1:0] shutdown,
    bw_data_if.array data
);

  import bw_pkg::*;

  localparam int unsigned SET_W = $clog2(NUM_SETS);
  localparam int unsigned ROW_W = WORDS * WORD_CODE_W;

  if (NUM_SETS < 2 || 2 ** SET_W != NUM_SETS || SET_W > 16) begin : g_bad_sets
    $error("bw_data_array: NUM_SETS must be a power of two up to 65536");
  end
  if (NUM_WAYS < 2 || NUM_WAYS > MAX_WAYS) begin : g_bad_ways
    $error("bw_data_array: NUM_WAYS out of range");
  end

  logic [SET_W-1:0] set_index;
  logic [ROW_W-1:0] write_row;
  logic [NUM_WAYS-1:0] way_select;
  logic [NUM_WAYS-1:0] read_way_q;
  logic [NUM_WAYS-1:0][ROW_W-1:0] read_rows;
  logic unused_inputs;

  // The array keeps no control state, so reset is not used
  assign unused_inputs = ^{rst_n, data.set};
  assign set_index = data.set[SET_W-1:0];

  // Decode the way
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_select
    assign way_select[way] = data.way == WAY_W'(way);
  end

  // Encode each word, flipping check bits of poisoned words
  for (genvar word = 0; word < WORDS; word++) begin : g_encode
    logic [WORD_CHECK_W-1:0] check;

    bw_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data (data.wdata[word*WORD_W+:WORD_W]),
        .check(check)
    );

    assign write_row[word*WORD_CODE_W+:WORD_CODE_W] = {
      data.wpoison[word] ? check ^ POISON_FLIP : check, data.wdata[word*WORD_W+:WORD_W]
    };
  end

  // One RAM per way, so that a way's RAM can be shut down alone
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
    bw_ram_1rw #(
        .DEPTH (NUM_SETS),
        .WIDTH (ROW_W),
        .GROUPS(WORDS)
    ) u_ram (
        .clk     (clk),
        .shutdown(shutdown[way]),
        .req     (data.req && way_select[way]),
        .we      (data.write),
        .wmask   (data.word_en),
        .addr    (set_index),
        .wdata   (write_row),
        .rdata   (read_rows[way])
    );
  end

  // Remember the way of the last read, as each RAM holds its own last read
  always_ff @(posedge clk) begin
    if (data.req && !data.write) begin
      read_way_q <= way_select;
    end
  end

  // Select the way with a one-hot AND-OR. Stage O corrects the held read, because after layout
  // the read multiplexer takes the whole cycle.
  always_comb begin
    data.rcode = '0;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      data.rcode |= read_rows[way] & {ROW_W{read_way_q[way]}};
    end
  end

endmodule
