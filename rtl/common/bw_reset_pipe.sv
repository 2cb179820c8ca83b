// Registered reset copies

module bw_reset_pipe #(
    parameter int unsigned STAGES = 1,
    parameter int unsigned COPIES = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [COPIES-1:0] rst_n_copy
);

  if (STAGES < 1 || COPIES < 1) begin : g_bad_size
    $error("bw_reset_pipe: STAGES and COPIES must be at least 1");
  end

  // Pass the reset through the leading stages
  logic [STAGES-1:0] chain;
  assign chain[0] = rst_n;

  for (genvar s = 1; s < STAGES; s++) begin : g_stage
    logic stage_q;
    always_ff @(posedge clk) begin
      stage_q <= chain[s-1];
    end
    assign chain[s] = stage_q;
  end

  // Load every copy from the last stage
  always_ff @(posedge clk) begin
    rst_n_copy <= {COPIES{chain[STAGES-1]}};
  end

endmodule
