// Single-port RAM wrapper

module bw_ram_1rw #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned GROUPS = 1
) (
    input  logic                     clk,
    input  logic                     shutdown,
    input  logic                     req,
    input  logic                     we,
    input  logic [       GROUPS-1:0] wmask,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned GROUP_W = WIDTH / GROUPS;

  // Arrays above this size go to macros in a mapped build
  localparam int unsigned MACRO_MIN_BITS = 4096;

  if (DEPTH < 2 || GROUPS < 1 || GROUP_W * GROUPS != WIDTH) begin : g_bad_shape
    $error("bw_ram_1rw: DEPTH must be 2 or more and WIDTH a multiple of GROUPS");
  end

`ifdef BW_ASAP7_MACROS
  localparam bit USE_MACROS = 1'b1;
`else
  localparam bit USE_MACROS = 1'b0;
`endif
  localparam bit MAPPED = USE_MACROS && DEPTH * WIDTH > MACRO_MIN_BITS;

  logic enable;
  logic [WIDTH-1:0] read_data;

  // Hold the chip enable low while shut down
  assign enable = req && !shutdown;

  if (MAPPED) begin : g_macro
`ifdef BW_ASAP7_MACROS
    bw_ram_1rw_asap7 #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .GROUPS(GROUPS)
    ) u_asap7 (
        .clk  (clk),
        .req  (enable),
        .we   (we),
        .wmask(wmask),
        .addr (addr),
        .wdata(wdata),
        .rdata(read_data)
    );
`endif
  end else begin : g_array
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] read_q;
    logic shutdown_q;

    always_ff @(posedge clk) begin
      shutdown_q <= shutdown;
    end

    // Write enabled groups. A switched-off RAM loses its contents, so the array is filled with
    // unknown values as shutdown rises.
    always_ff @(posedge clk) begin
      if (shutdown && !shutdown_q) begin
        for (int unsigned row = 0; row < DEPTH; row++) begin
          memory[row] <= 'x;
        end
      end else if (enable && we) begin
        for (int unsigned g = 0; g < GROUPS; g++) begin
          if (wmask[g]) begin
            memory[addr][g*GROUP_W+:GROUP_W] <= wdata[g*GROUP_W+:GROUP_W];
          end
        end
      end
    end

    // Read, held until the next read. The compare keeps a read inside a memory whose depth is not
    // a power of two. From the first edge that samples shutdown high the output is unknown, as
    // that of an unpowered macro floats, until the first read after the wake.
    always_ff @(posedge clk) begin
      if (shutdown) begin
        read_q <= 'x;
      end else if (enable && !we) begin
        read_q <= 32'(addr) < DEPTH ? memory[addr] : '0;
      end
    end
    assign read_data = read_q;
  end

  // Clamp the read data while shut down. The clamp stays out of the macro tiling, which synthesis
  // keeps whole in the layout build, so that it merges with the parent's way select and adds no
  // gate to the read path.
  assign rdata = shutdown ? '0 : read_data;

endmodule
