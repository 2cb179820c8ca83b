// Replacement LFSR

module bw_lfsr #(
    parameter int unsigned WIDTH = 16
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] seed,
    input  logic             advance,
    output logic [WIDTH-1:0] value
);

  if (WIDTH != bw_pkg::LFSR_W) begin : g_bad_width
    $error("bw_lfsr: the polynomial is defined for LFSR_W bits only");
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value <= seed;
    end else if (advance) begin
      value <= bw_pkg::lfsr_next(value);
    end
  end

endmodule
