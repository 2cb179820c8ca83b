// Round-robin arbiter

module bw_rr_arb #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = N > 1 ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             take,
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_idx
);

  localparam logic [IDX_W-1:0] LAST = IDX_W'(N - 1);

  logic [IDX_W-1:0] priority_q;
  logic found;

  bw_pick_from #(
      .N(N)
  ) u_pick (
      .req  (req),
      .start(priority_q),
      .found(found),
      .idx  (grant_idx)
  );

  assign grant = found ? N'(1) << grant_idx : '0;

  // Move priority past a used grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_q <= '0;
    end else if (take && found) begin
      priority_q <= grant_idx == LAST ? '0 : grant_idx + 1'b1;
    end
  end

endmodule
