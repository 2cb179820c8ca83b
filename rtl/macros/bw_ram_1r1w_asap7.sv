// Two-port RAM on ASAP7 fakeregfile macros

module bw_ram_1r1w_asap7 #(
    parameter int unsigned DEPTH  = 512,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned GROUPS = 1
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [       GROUPS-1:0] wr_mask,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data
);

  localparam bw_asap7_pkg::regfile_kind_t KIND = bw_asap7_pkg::regfile_kind(DEPTH, WIDTH);
  localparam int unsigned MACRO_DEPTH = bw_asap7_pkg::REGFILE_DEPTH[KIND];
  localparam int unsigned MACRO_WIDTH = bw_asap7_pkg::REGFILE_WIDTH[KIND];
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned GROUP_W = WIDTH / GROUPS;
  localparam int unsigned FOLD = bw_asap7_pkg::regfile_fold(KIND, WIDTH);
  localparam int unsigned FOLD_W = $clog2(FOLD);
  localparam int unsigned ENTRY_W = FOLD_W > 0 ? FOLD_W : 1;
  localparam int unsigned COLUMNS = bw_asap7_pkg::regfile_columns(KIND, WIDTH);
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam int unsigned ROWS = bw_asap7_pkg::regfile_rows(KIND, DEPTH, WIDTH);
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  // Address bits: entry within a word, macro address, macro row
  localparam int unsigned LINE_W = ADDR_W > FOLD_W ? ADDR_W - FOLD_W : 1;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ENTRY_W-1:0] entry;
  } location_t;

  function automatic location_t locate(logic [ADDR_W-1:0] address);
    location_t location;
    logic [LINE_W-1:0] line;
    location = '0;
    line = LINE_W'(address >> FOLD_W);
    if (FOLD > 1) begin
      location.entry = ENTRY_W'(address);
    end
    location.macro_addr = MACRO_ADDR_W'(line);
    if (ROWS > 1) begin
      location.row = ROW_W'(line >> MACRO_ADDR_W);
    end
    return location;
  endfunction

  location_t read_at;
  location_t write_at;
  logic [ROW_W-1:0] read_row_q;
  logic [ENTRY_W-1:0] read_entry_q;
  logic [PADDED_W-1:0] write_word;
  logic [PADDED_W-1:0] write_bits;
  logic [ROWS-1:0][PADDED_W-1:0] read_words;
  logic [PADDED_W-1:0] read_word;

  assign read_at  = locate(rd_addr);
  assign write_at = locate(wr_addr);

  // Place the entry and its group mask within the macro word
  always_comb begin
    write_word = '0;
    write_bits = '0;
    for (int unsigned e = 0; e < FOLD; e++) begin
      if (FOLD == 1 || write_at.entry == e[ENTRY_W-1:0]) begin
        write_word[e*WIDTH+:WIDTH] = wr_data;
        for (int unsigned g = 0; g < GROUPS; g++) begin
          write_bits[e*WIDTH+g*GROUP_W+:GROUP_W] = {GROUP_W{wr_mask[g]}};
        end
      end
    end
  end

  // Tile rows and columns
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic read_enable;
    logic write_enable;

    assign read_enable  = rd_en && (ROWS == 1 || read_at.row == ROW_W'(r));
    assign write_enable = wr_en && (ROWS == 1 || write_at.row == ROW_W'(r));

    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      bw_asap7_regfile_tile #(
          .KIND(KIND)
      ) u_tile (
          .clk    (clk),
          .rd_en  (read_enable),
          .rd_addr(read_at.macro_addr),
          .rd_data(read_words[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wr_en  (write_enable),
          .wr_mask(write_bits[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wr_addr(write_at.macro_addr),
          .wr_data(write_word[c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // Remember where the last read went
  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_row_q   <= read_at.row;
      read_entry_q <= read_at.entry;
    end
  end

  // Select row and entry of the last read
  assign read_word = 32'(read_row_q) < ROWS ? read_words[read_row_q] : '0;
  always_comb begin
    rd_data = read_word[WIDTH-1:0];
    for (int unsigned e = 1; e < FOLD; e++) begin
      if (read_entry_q == e[ENTRY_W-1:0]) begin
        rd_data = read_word[e*WIDTH+:WIDTH];
      end
    end
  end

endmodule
