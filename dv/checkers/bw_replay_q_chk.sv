// Replay queue checks

module bw_replay_q_chk
  import bw_pkg::*;
  import bw_tag_pipe_pkg::*;
#(
    parameter int unsigned DEPTH = RQ_DEPTH,
    parameter int unsigned WAIT_LIMIT = 100000
) (
    input logic clk,
    input logic rst_n,
    input logic [DEPTH-1:0] valid_q,
    input logic [DEPTH-1:0] inflight_q,
    input logic [RQ_W:0] free_count,
    input logic [RQ_W:0] maint_count,
    input logic enq_valid,
    input logic enq_replay,
    input logic [RQ_W-1:0] enq_idx,
    input logic release_valid,
    input logic [RQ_W-1:0] release_idx,
    input logic out_valid,
    input logic out_take,
    input op_t [DEPTH-1:0] op_q
);

  // Stay silent until the first reset and at each edge that releases reset
  // The reset copies and the testbench's reset start from random state and can read low for up to
  // three edges before the first reset reaches the unit, so a reset counts once it was low at four.
  // Simulation may start from random state, and the unit's reset is a register that changes at the
  // release edge, where a simulator may evaluate disable iff on its new value.
  logic reset_seen = 1'b0;
  logic [1:0] reset_lows_q = '0;
  logic running_q = 1'b0;
  logic checks_off;

  assign checks_off = !rst_n || !running_q;

  always_ff @(posedge clk) begin
    reset_lows_q <= rst_n ? '0 : reset_lows_q + 2'(reset_lows_q != '1);
    if (!rst_n && reset_lows_q == '1) begin
      reset_seen <= 1'b1;
    end
    running_q <= reset_seen && rst_n;
  end

  a_free_count :
  assert property (@(posedge clk) disable iff (checks_off) 32'(free_count) == DEPTH - $countones(
      valid_q
  ));

  a_new_has_room :
  assert property (@(posedge clk) disable iff (checks_off) enq_valid && !enq_replay |-> !(&valid_q));

  a_requeue_in_flight :
  assert property (@(posedge clk) disable iff (checks_off)
      enq_valid && enq_replay |-> valid_q[enq_idx] && inflight_q[enq_idx]);

  a_release_in_flight :
  assert property (@(posedge clk) disable iff (checks_off)
      release_valid |-> valid_q[release_idx] && inflight_q[release_idx]);

  a_take_ready :
  assert property (@(posedge clk) disable iff (checks_off) out_take |-> out_valid);

  a_single_exit :
  assert property (@(posedge clk) disable iff (checks_off) !(enq_valid && release_valid));

  // Leave the last slots to port requests
  localparam int unsigned MAINT_KEEP = 4;
  logic [DEPTH-1:0] maint_entry;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      maint_entry[i] = valid_q[i] && op_q[i].kind == OP_MAINT;
    end
  end

  a_maint_keep :
  assert property (@(posedge clk) disable iff (checks_off) $countones(maint_entry) <= DEPTH - MAINT_KEEP);

  a_maint_count :
  assert property (@(posedge clk) disable iff (checks_off) 32'(maint_count) == $countones(maint_entry));

  // No entry waits forever
  for (genvar i = 0; i < DEPTH; i++) begin : g_wait
    int unsigned waited;
    always_ff @(posedge clk) begin
      if (!rst_n || !valid_q[i] || inflight_q[i]) begin
        waited <= 0;
      end else begin
        waited <= waited + 1;
      end
    end

    a_not_lost :
    assert property (@(posedge clk) disable iff (checks_off) waited < WAIT_LIMIT);
  end

endmodule

bind bw_replay_q bw_replay_q_chk #(
    .DEPTH(DEPTH)
) u_bw_replay_q_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid_q      (valid_q),
    .inflight_q   (inflight_q),
    .free_count   (free_count),
    .maint_count  (maint_count),
    .enq_valid    (enq_valid),
    .enq_replay   (enq_op.replay),
    .enq_idx      (enq_op.rq_idx),
    .release_valid(release_valid),
    .release_idx  (release_idx),
    .out_valid    (out_valid),
    .out_take     (out_take),
    .op_q         (op_q)
);
