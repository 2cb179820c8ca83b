// Slice output queue for one port

module bw_out_q
  import bw_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Stage O push
    input  logic push,
    input  rsp_t push_data,
    output logic space,

    bw_rsp_if.src rsp
);

  logic [$clog2(DEPTH + 1)-1:0] count;

  bw_fifo #(
      .WIDTH($bits(rsp_t)),
      .DEPTH(DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(space),
      .in_data(push_data),
      .out_valid(rsp.valid),
      .out_ready(rsp.ready),
      .out_data(rsp.rsp),
      .count(count)
  );

  logic unused_count;
  assign unused_count = ^count;

endmodule
