// Tag array with SECDED

module bw_tag_pipe_tags
  import bw_pkg::*;
#(
    parameter  int unsigned NUM_WAYS = 16,
    parameter  int unsigned NUM_SETS = 2048,
    localparam int unsigned SET_W    = $clog2(NUM_SETS),
    localparam int unsigned TAG_W    = LINE_ADDR_W - SET_W
) (
    input logic clk,

    // Ways whose tags are read, and ways whose RAMs are shut down
    input logic [NUM_WAYS-1:0] lookup,
    input logic [NUM_WAYS-1:0] shutdown,

    // Stage T access
    input logic             read,
    input logic             write,
    input logic [SET_W-1:0] set,
    input logic [WAY_W-1:0] write_way,
    input logic [TAG_W-1:0] write_tag,

    // Stage C results of the last read
    input  logic [   TAG_W-1:0]                   compare_tag,
    output logic [NUM_WAYS-1:0]                   raw_match,
    output logic [NUM_WAYS-1:0]                   syndrome_nonzero,
    output logic [NUM_WAYS-1:0]                   uncorrectable,
    output logic [NUM_WAYS-1:0][       TAG_W-1:0] stored_tag,
    output logic [NUM_WAYS-1:0][       TAG_W-1:0] corrected_tag,
    output logic [NUM_WAYS-1:0][WORD_CHECK_W-1:0] syndrome
);

  localparam int unsigned CHECK_W = secded_check_w(TAG_W);
  localparam int unsigned CODE_W = TAG_W + CHECK_W;

  logic [CHECK_W-1:0] write_check;

  // Encode the written tag
  bw_secded_enc #(
      .DATA_W(TAG_W)
  ) u_enc (
      .data (write_tag),
      .check(write_check)
  );

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
    logic [CODE_W-1:0] code;
    logic [CHECK_W-1:0] way_syndrome;
    logic single;
    logic double;
    logic way_write;

    assign way_write = write && write_way == WAY_W'(way);

    bw_ram_1rw #(
        .DEPTH (NUM_SETS),
        .WIDTH (CODE_W),
        .GROUPS(1)
    ) u_ram (
        .clk     (clk),
        .shutdown(shutdown[way]),
        .req     ((read && lookup[way]) || way_write),
        .we      (way_write),
        .wmask   (1'b1),
        .addr    (set),
        .wdata   ({write_check, write_tag}),
        .rdata   (code)
    );

    // Compare raw and decode alongside
    assign stored_tag[way] = code[TAG_W-1:0];
    assign raw_match[way]  = code[TAG_W-1:0] == compare_tag;

    bw_secded_dec #(
        .DATA_W(TAG_W)
    ) u_dec (
        .data    (code[TAG_W-1:0]),
        .check   (code[CODE_W-1:TAG_W]),
        .data_out(corrected_tag[way]),
        .syndrome(way_syndrome),
        .single  (single),
        .double  (double)
    );
    assign syndrome_nonzero[way] = |way_syndrome;
    assign syndrome[way] = WORD_CHECK_W'(way_syndrome);
    assign uncorrectable[way] = double;

    logic unused_single;
    assign unused_single = single;
  end

endmodule
