// Slice answers to one port

module bw_rsp_xbar
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8
) (
    input logic clk,
    input logic rst_n,
    bw_rsp_if.dst in[NUM_SLICES],
    bw_rsp_if.src out
);

  localparam int unsigned INDEX_W = NUM_SLICES > 1 ? $clog2(NUM_SLICES) : 1;

  logic [NUM_SLICES-1:0] request;
  logic [NUM_SLICES-1:0] grant;
  logic [INDEX_W-1:0] unused_grant_index;
  rsp_t [NUM_SLICES-1:0] answer;
  logic load;
  logic out_valid_q;
  rsp_t out_q;
  rsp_t chosen;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign request[s]  = in[s].valid;
    assign answer[s]   = in[s].rsp;
    assign in[s].ready = grant[s] && load;
  end

  // Take one answer per cycle, round-robin over the slices
  assign load = (|request) && (!out_valid_q || out.ready);

  bw_rr_arb #(
      .N(NUM_SLICES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(request),
      .take(load),
      .grant(grant),
      .grant_idx(unused_grant_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
    end else if (out.ready) begin
      out_valid_q <= 1'b0;
    end
  end

  // Select with the one-hot grant, which never points past the last slice
  always_comb begin
    chosen = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      chosen |= grant[s] ? answer[s] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_q <= chosen;
    end
  end

  assign out.valid = out_valid_q;
  assign out.rsp   = out_q;

endmodule
