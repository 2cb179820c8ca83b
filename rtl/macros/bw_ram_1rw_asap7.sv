// Single-port RAM on ASAP7 fakeram macros

module bw_ram_1rw_asap7 #(
    parameter int unsigned DEPTH  = 4096,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned GROUPS = 1
) (
    input  logic                     clk,
    input  logic                     req,
    input  logic                     we,
    input  logic [       GROUPS-1:0] wmask,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam bw_asap7_pkg::ram_kind_t KIND = bw_asap7_pkg::ram_kind(DEPTH, WIDTH, GROUPS);
  localparam int unsigned MACRO_DEPTH = bw_asap7_pkg::RAM_DEPTH[KIND];
  localparam int unsigned MACRO_WIDTH = bw_asap7_pkg::RAM_WIDTH[KIND];
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned GROUP_W = WIDTH / GROUPS;
  localparam int unsigned COLUMNS = bw_asap7_pkg::ram_columns(KIND, GROUP_W);
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam int unsigned ROWS = bw_asap7_pkg::ceil_div(DEPTH, MACRO_DEPTH);
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  logic [MACRO_ADDR_W-1:0] macro_addr;
  logic [ROWS-1:0] row_select;
  logic [ROWS-1:0][GROUPS-1:0][PADDED_W-1:0] read_words;
  logic [ROW_W-1:0] read_row;

  // Split the address into macro row and macro address
  if (ROWS > 1) begin : g_rows
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row_q;

    assign macro_addr = addr[MACRO_ADDR_W-1:0];
    assign row = addr[ADDR_W-1:MACRO_ADDR_W];
    for (genvar r = 0; r < ROWS; r++) begin : g_select
      assign row_select[r] = row == ROW_W'(r);
    end

    // Remember which row the last read used
    always_ff @(posedge clk) begin
      if (req && !we) begin
        read_row_q <= row;
      end
    end
    assign read_row = read_row_q;
  end else begin : g_one_row
    assign macro_addr = MACRO_ADDR_W'(addr);
    assign row_select = 1'b1;
    assign read_row   = '0;
  end

  // Tile rows, groups and columns
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic [PADDED_W-1:0] write_word;
      logic enable;

      assign write_word = PADDED_W'(wdata[g*GROUP_W+:GROUP_W]);
      assign enable = req && row_select[r] && (!we || wmask[g]);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        bw_asap7_ram_tile #(
            .KIND(KIND)
        ) u_tile (
            .clk  (clk),
            .ce   (enable),
            .we   (we),
            .addr (macro_addr),
            .wdata(write_word[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(read_words[r][g][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  // Select the row of the last read
  for (genvar g = 0; g < GROUPS; g++) begin : g_read
    assign rdata[g*GROUP_W+:GROUP_W] = 32'(read_row) < ROWS ? read_words[read_row][g][GROUP_W-1:0] : '0;
  end

endmodule
