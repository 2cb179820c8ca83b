// Victim choice proof harness

module bw_repl_fv
  import bw_pkg::*;
#(
    parameter int unsigned NUM_WAYS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_WAYS-1:0] valid,
    input logic [NUM_WAYS-1:0] pending,
    input logic [NUM_WAYS-1:0] mask,
    input cost_t [NUM_WAYS-1:0] cost,
    input logic advance
);

  localparam int unsigned WAY_IDX_W = $clog2(NUM_WAYS);

  logic found;
  logic [WAY_W-1:0] victim;
  logic victim_valid;
  cost_t [NUM_WAYS-1:0] cost_after;
  logic [LFSR_W-1:0] lfsr;
  logic [WAY_IDX_W-1:0] victim_index;

  bw_repl #(
      .NUM_WAYS(NUM_WAYS)
  ) u_repl (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (valid),
      .pending     (pending),
      .mask        (mask),
      .cost        (cost),
      .advance     (advance),
      .found       (found),
      .victim      (victim),
      .victim_valid(victim_valid),
      .cost_after  (cost_after),
      .lfsr        (lfsr)
  );

  assign victim_index = victim[WAY_IDX_W-1:0];

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Properties
  always_comb begin
    if (started_q && rst_n) begin
      a_found : assert (found == |(mask & ~pending));
      if (found) begin
        a_victim_legal : assert (32'(victim) < NUM_WAYS && mask[victim_index] &&
                                 !pending[victim_index]);
        a_victim_valid : assert (victim_valid == valid[victim_index]);
      end
    end
  end

endmodule
