// Slice data array

module bw_data_array #(
    parameter int unsigned NUM_SETS = 2048,
    parameter int unsigned NUM_WAYS = 16
) (
    input logic clk,
    input logic rst_n,
    bw_data_if.array data
);

  import bw_pkg::*;

  localparam int unsigned LINES = NUM_SETS * NUM_WAYS;
  localparam int unsigned LINE_INDEX_W = $clog2(LINES);
  localparam int unsigned SET_W = $clog2(NUM_SETS);
  localparam int unsigned WAY_BITS = $clog2(NUM_WAYS);
  localparam int unsigned ROW_W = WORDS * WORD_CODE_W;

  if (NUM_SETS < 2 || 2 ** SET_W != NUM_SETS || SET_W > 16) begin : g_bad_sets
    $error("bw_data_array: NUM_SETS must be a power of two up to 65536");
  end
  if (NUM_WAYS < 2 || NUM_WAYS > MAX_WAYS) begin : g_bad_ways
    $error("bw_data_array: NUM_WAYS out of range");
  end

  logic [SET_W-1:0] set_index;
  logic [LINE_INDEX_W-1:0] line_index;
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] read_row;
  logic unused_inputs;

  // The array keeps no control state, so reset is not used
  assign unused_inputs = ^{rst_n, data.set, data.way};
  assign set_index = data.set[SET_W-1:0];

  // Place the ways of a set next to each other
  if (2 ** WAY_BITS == NUM_WAYS) begin : g_way_field
    assign line_index = {set_index, data.way[WAY_BITS-1:0]};
  end else begin : g_way_multiple
    assign line_index = LINE_INDEX_W'(set_index) * LINE_INDEX_W'(NUM_WAYS) +
        LINE_INDEX_W'(data.way);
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

  bw_ram_1rw #(
      .DEPTH (LINES),
      .WIDTH (ROW_W),
      .GROUPS(WORDS)
  ) u_ram (
      .clk  (clk),
      .req  (data.req),
      .we   (data.write),
      .wmask(data.word_en),
      .addr (line_index),
      .wdata(write_row),
      .rdata(read_row)
  );

  // Hand the held read over undecoded. Stage O corrects it, because after layout the read
  // multiplexer of the macros takes the whole cycle.
  assign data.rcode = read_row;

endmodule
