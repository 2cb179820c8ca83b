// First set bit at or after a start index, wrapping

module bw_pick_from #(
    parameter  int unsigned N     = 16,
    localparam int unsigned IDX_W = N > 1 ? $clog2(N) : 1
) (
    input  logic [    N-1:0] req,
    input  logic [IDX_W-1:0] start,
    output logic             found,
    output logic [IDX_W-1:0] idx
);

  logic [N-1:0] at_or_above;
  logic [N-1:0] upper;
  logic [N-1:0] upper_first;
  logic [N-1:0] lower_first;
  logic [N-1:0] first;

  // Mask off bits below start
  assign at_or_above = {N{1'b1}} << start;
  assign upper = req & at_or_above;

  // Isolate the lowest set bit of each half
  assign upper_first = upper & (~upper + 1'b1);
  assign lower_first = req & (~req + 1'b1);
  assign first = (|upper) ? upper_first : lower_first;
  assign found = |req;

  // Encode the one-hot pick, one OR tree per index bit
  for (genvar b = 0; b < IDX_W; b++) begin : g_encode
    logic [N-1:0] has_bit;
    for (genvar i = 0; i < N; i++) begin : g_index
      assign has_bit[i] = ((i >> b) & 1) == 1;
    end
    assign idx[b] = |(first & has_bit);
  end

endmodule
