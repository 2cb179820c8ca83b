// Replay queue

module bw_replay_q
  import bw_pkg::*;
  import bw_tag_pipe_pkg::*;
#(
    parameter int unsigned DEPTH = RQ_DEPTH,
    parameter int unsigned SET_W = 4
) (
    input logic clk,
    input logic rst_n,

    // Free slots and maintenance entries for admission
    output logic [RQ_W:0] free_count,
    output logic [RQ_W:0] maint_count,

    // Stage C line match against older entries
    input  line_addr_t            match_line,
    input  logic                  match_self_valid,
    input  logic       [RQ_W-1:0] match_self_idx,
    output logic                  match_hit,
    output logic                  match_kept,

    // Stage D replay of a new op or of one issued from here
    input logic         enq_valid,
    input op_t          enq_op,
    input replay_wait_e enq_wait,

    // Stage D exit of an issued op that did not replay again
    input logic            release_valid,
    input logic [RQ_W-1:0] release_idx,

    // Wake-up events
    input logic             fill_commit,
    input logic [SET_W-1:0] fill_set,
    input logic             tag_fixed,

    // Oldest ready entry to stage A
    output logic out_valid,
    output op_t  out_op,
    input  logic out_take
);

  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0] inflight_q;
  logic [DEPTH-1:0] woken_q;
  replay_wait_e [DEPTH-1:0] wait_q;
  logic [DEPTH-1:0][DEPTH-1:0] older_q;
  logic [DEPTH-1:0][DEPTH-1:0] same_line_q;
  op_t [DEPTH-1:0] op_q;
  logic [RQ_W:0] free_count_q;
  logic [RQ_W:0] maint_count_q;

  logic [DEPTH-1:0] fill_wakes;
  logic [DEPTH-1:0] blocked;
  logic [DEPTH-1:0] ready;
  logic [DEPTH-1:0] pick;
  logic [RQ_W-1:0] pick_idx;
  logic [RQ_W-1:0] new_idx;
  logic new_entry;
  logic requeue;
  logic [DEPTH-1:0] new_same_line;

  logic [DEPTH-1:0][DEPTH-1:0] older_than;

  // Line order and readiness
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      for (int unsigned j = 0; j < DEPTH; j++) begin
        older_than[i][j] = older_q[j][i];
      end
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      blocked[i] = |(valid_q & same_line_q[i] & older_than[i]);
      ready[i] = valid_q[i] && !inflight_q[i] && !blocked[i] &&
          (wait_q[i] == WAIT_LINE || woken_q[i]);
    end
  end

  // Wake a set walk only at a fill of its own set, because only such a fill clears a pending way there
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      fill_wakes[i] = fill_commit && wait_q[i] == WAIT_FILL &&
          (!op_q[i].set_walk || op_q[i].line[SET_W-1:0] == fill_set);
    end
  end

  // Pick the oldest ready entry
  always_comb begin
    pick_idx = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      pick[i] = ready[i] && !(|(ready & older_than[i]));
      if (pick[i]) begin
        pick_idx = RQ_W'(i);
      end
    end
  end
  assign out_valid = |ready;
  assign out_op = op_q[pick_idx];

  // Match a line against older entries. A set walk has no line, but fences every other op of its
  // set while it waits. The kept match leaves out the entry released in this cycle, which no longer
  // counts once the matching op has waited a cycle in D.
  always_comb begin
    match_hit  = 1'b0;
    match_kept = 1'b0;
    for (int unsigned j = 0; j < DEPTH; j++) begin
      if (valid_q[j] && (op_q[j].set_walk ? op_q[j].line[SET_W-1:0] == match_line[SET_W-1:0] :
                         op_q[j].line == match_line) &&
          (!match_self_valid || older_q[j][match_self_idx])) begin
        match_hit = 1'b1;
        if (!(release_valid && release_idx == RQ_W'(j))) begin
          match_kept = 1'b1;
        end
      end
    end
  end

  // Choose a slot for a new entry
  always_comb begin
    new_idx = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        new_idx = RQ_W'(i);
      end
    end
    for (int unsigned j = 0; j < DEPTH; j++) begin
      new_same_line[j] = valid_q[j] && !enq_op.set_walk && (op_q[j].set_walk ?
          op_q[j].line[SET_W-1:0] == enq_op.line[SET_W-1:0] : op_q[j].line == enq_op.line);
    end
  end
  assign requeue   = enq_valid && enq_op.replay;
  assign new_entry = enq_valid && !enq_op.replay;

  // Entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      inflight_q <= '0;
      woken_q <= '0;
      wait_q <= '{default: WAIT_LINE};
      older_q <= '0;
      same_line_q <= '0;
      free_count_q <= (RQ_W + 1)'(DEPTH);
      maint_count_q <= '0;
    end else begin
      // Wake waiting entries
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (fill_wakes[i] || (wait_q[i] == WAIT_TAG && tag_fixed)) begin
          woken_q[i] <= 1'b1;
        end
      end

      // Issue to stage A. The entry stays until its op leaves D, so an op that replays again keeps its
      // place in line order.
      if (out_take) begin
        inflight_q[pick_idx] <= 1'b1;
      end

      // Put an issued op back to wait
      if (requeue) begin
        inflight_q[enq_op.rq_idx] <= 1'b0;
        wait_q[enq_op.rq_idx] <= enq_wait;
        woken_q[enq_op.rq_idx] <= enq_wait == WAIT_TAG && tag_fixed;
      end

      // Add a new op behind every entry
      if (new_entry) begin
        valid_q[new_idx] <= 1'b1;
        inflight_q[new_idx] <= 1'b0;
        wait_q[new_idx] <= enq_wait;
        woken_q[new_idx] <= enq_wait == WAIT_TAG && tag_fixed;
        for (int unsigned j = 0; j < DEPTH; j++) begin
          older_q[j][new_idx] <= valid_q[j] && !(release_valid && release_idx == RQ_W'(j));
          older_q[new_idx][j] <= 1'b0;
          same_line_q[new_idx][j] <= new_same_line[j];
          same_line_q[j][new_idx] <= new_same_line[j];
        end
      end

      // Drop an op that finished
      if (release_valid) begin
        valid_q[release_idx] <= 1'b0;
      end

      if (new_entry && !release_valid) begin
        free_count_q <= free_count_q - 1'b1;
      end else if (release_valid && !new_entry) begin
        free_count_q <= free_count_q + 1'b1;
      end
      if (new_entry && enq_op.kind == OP_MAINT) begin
        maint_count_q <= maint_count_q + 1'b1;
      end else if (release_valid && op_q[release_idx].kind == OP_MAINT) begin
        maint_count_q <= maint_count_q - 1'b1;
      end
    end
  end

  // Entry payload
  always_ff @(posedge clk) begin
    if (new_entry) begin
      op_q[new_idx] <= enq_op;
      op_q[new_idx].replay <= 1'b1;
      op_q[new_idx].rq_idx <= new_idx;
    end
  end

  assign free_count  = free_count_q;
  assign maint_count = maint_count_q;

endmodule
