// RAM wrapper as a way drives it

module bw_ram_1rw_seen #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned GROUPS = 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     shutdown,
    input  logic                     req,
    input  logic                     we,
    input  logic [       GROUPS-1:0] wmask,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // Hold the RAM shut down through reset. Every wrapper of the cache belongs to one way, and the
  // way power controller keeps each way shut down from reset until its power-good is seen.
  bw_ram_1rw #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .GROUPS(GROUPS)
  ) u_ram (
      .clk     (clk),
      .shutdown(shutdown || !rst_n),
      .req     (req),
      .we      (we),
      .wmask   (wmask),
      .addr    (addr),
      .wdata   (wdata),
      .rdata   (rdata)
  );

endmodule
