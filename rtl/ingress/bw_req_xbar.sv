// Request demultiplexer to the home slice

module bw_req_xbar #(
    parameter int unsigned NUM_SLICES = 8
) (
    bw_req_if.dst in,
    bw_req_if.src out[NUM_SLICES]
);

  logic [NUM_SLICES-1:0] ready;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign out[s].valid = in.valid && in.slice == bw_pkg::SLICE_W'(s);
    assign out[s].slice = in.slice;
    assign out[s].req = in.req;
    assign ready[s] = out[s].ready && in.slice == bw_pkg::SLICE_W'(s);
  end

  assign in.ready = |ready;

endmodule
