// State array with reset walk

module bw_tag_pipe_state
  import bw_pkg::*;
  import bw_tag_pipe_pkg::*;
#(
    parameter  int unsigned NUM_WAYS = 16,
    parameter  int unsigned NUM_SETS = 2048,
    localparam int unsigned SET_W    = $clog2(NUM_SETS)
) (
    input logic clk,
    input logic rst_n,

    output logic walk_done,

    // Stage T read, row in stage C
    input  logic                      read,
    input  logic       [   SET_W-1:0] read_set,
    output way_state_t [NUM_WAYS-1:0] read_row,

    // Stage M write
    input logic                      write,
    input logic       [   SET_W-1:0] write_set,
    input way_state_t [NUM_WAYS-1:0] write_row
);

  localparam int unsigned ROW_W = NUM_WAYS * STATE_W;
  localparam logic [SET_W-1:0] LAST_SET = SET_W'(NUM_SETS - 1);

  logic walking_q;
  logic [SET_W-1:0] walk_set_q;
  logic [ROW_W-1:0] read_data;

  // Clear one row per cycle after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking_q  <= 1'b1;
      walk_set_q <= '0;
    end else if (walking_q) begin
      walk_set_q <= walk_set_q + 1'b1;
      if (walk_set_q == LAST_SET) begin
        walking_q <= 1'b0;
      end
    end
  end
  assign walk_done = !walking_q;

  bw_ram_1r1w #(
      .DEPTH (NUM_SETS),
      .WIDTH (ROW_W),
      .GROUPS(1)
  ) u_ram (
      .clk    (clk),
      .rd_en  (read),
      .rd_addr(read_set),
      .rd_data(read_data),
      .wr_en  (walking_q || write),
      .wr_mask(1'b1),
      .wr_addr(walking_q ? walk_set_q : write_set),
      .wr_data(walking_q ? '0 : ROW_W'(write_row))
  );
  assign read_row = read_data;

endmodule
