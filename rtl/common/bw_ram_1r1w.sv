// Two-port RAM wrapper, one read and one write port

module bw_ram_1r1w #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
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

  localparam int unsigned GROUP_W = WIDTH / GROUPS;

  // Arrays above this size go to macros in a mapped build
  localparam int unsigned MACRO_MIN_BITS = 4096;

  if (DEPTH < 2 || GROUPS < 1 || GROUP_W * GROUPS != WIDTH) begin : g_bad_shape
    $error("bw_ram_1r1w: DEPTH must be 2 or more and WIDTH a multiple of GROUPS");
  end

`ifdef BW_ASAP7_MACROS
  localparam bit USE_MACROS = 1'b1;
`else
  localparam bit USE_MACROS = 1'b0;
`endif
  localparam bit MAPPED = USE_MACROS && DEPTH * WIDTH > MACRO_MIN_BITS;

  if (MAPPED) begin : g_macro
`ifdef BW_ASAP7_MACROS
    bw_ram_1r1w_asap7 #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .GROUPS(GROUPS)
    ) u_asap7 (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_mask(wr_mask),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
`endif
  end else begin : g_array
    logic [WIDTH-1:0] memory[DEPTH];

    // Write enabled groups
    always_ff @(posedge clk) begin
      if (wr_en) begin
        for (int unsigned g = 0; g < GROUPS; g++) begin
          if (wr_mask[g]) begin
            memory[wr_addr][g*GROUP_W+:GROUP_W] <= wr_data[g*GROUP_W+:GROUP_W];
          end
        end
      end
    end

    // Read old data on a same-address write
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= memory[rd_addr];
      end
    end
  end

endmodule
