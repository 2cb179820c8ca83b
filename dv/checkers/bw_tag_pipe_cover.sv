// Tag pipeline cover points

module bw_tag_pipe_cover
  import bw_pkg::*;
#(
    parameter int unsigned NUM_WAYS = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        commit_valid,
    input op_kind_e                    commit_kind,
    input outcome_e                    commit_outcome,
    input logic         [   WAY_W-1:0] commit_way,
    input fill_src_e                   commit_src,
    input logic         [  MSHR_W-1:0] commit_mshr,
    input logic                        commit_stash,
    input logic                        commit_alloc,
    input logic                        commit_io,
    input logic                        commit_set_walk,
    input logic                        commit_evict,
    input logic                        ways_filter,
    input logic                        fetch_valid,
    input fill_src_e                   fetch_src,
    input logic                        repl_advance,
    input logic         [   WAY_W-1:0] repl_victim,
    input logic         [NUM_WAYS-1:0] repl_valid,
    input logic         [NUM_WAYS-1:0] repl_pending,
    input logic         [NUM_WAYS-1:0] repl_mask,
    input logic         [NUM_WAYS-1:0] repl_on,
    input cost_t        [NUM_WAYS-1:0] repl_cost,
    input logic                        hit_ahead_same_set,
    input logic                        advance,
    input logic                        commit_train,
    input logic                        discount_above_delta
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

  // Classify the eligible ways of the op in stage D
  logic [NUM_WAYS-1:0] eligible;
  logic all_eligible_at_three;

  assign eligible = repl_mask & repl_on & ~repl_pending;

  always_comb begin
    all_eligible_at_three = |eligible && (eligible & ~repl_valid) == '0;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      if (eligible[way] && repl_cost[way] != cost_t'(3)) begin
        all_eligible_at_three = 1'b0;
      end
    end
  end

  // Allocate while every eligible way is at cost 3 and a hit ahead raises one of the set
  c_all_ways_at_cost_three_while_hit_raises_one :
  cover property (@(posedge clk) disable iff (checks_off)
      repl_advance && all_eligible_at_three && hit_ahead_same_set);

  // Read a line that waits in the write-back buffer
  c_read_of_line_in_write_back_buffer :
  cover property (@(posedge clk) disable iff (checks_off)
      fetch_valid && fetch_src == SRC_WBUF && commit_kind == OP_READ);

  // Hit a resident line outside a shrunk mask, and allocate beside such a line
  c_hit_outside_way_mask :
  cover property (@(posedge clk) disable iff (checks_off)
      commit_valid && commit_outcome == OUT_HIT && commit_kind != OP_FILL
      && !repl_mask[commit_way[$clog2(NUM_WAYS)-1:0]]);

  c_miss_beside_lines_outside_way_mask :
  cover property (@(posedge clk) disable iff (checks_off)
      repl_advance && |(repl_valid & ~repl_mask));

  // Note the miss entries that a core's read allocated
  logic [MAX_MSHRS-1:0] core_read_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_read_entry <= '0;
    end else if (commit_valid && commit_alloc) begin
      core_read_entry[commit_mshr] <= commit_kind == OP_READ && !commit_io;
    end
  end

  // Sort the stashes that leave stage D
  logic stash_write;
  assign stash_write = commit_valid && commit_kind == OP_WRITE && commit_stash;

  c_stash_full_line_miss :
  cover property (@(posedge clk) disable iff (!rst_n)
      stash_write && commit_outcome == OUT_MISS && commit_src == SRC_FULL);

  c_stash_miss_from_memory :
  cover property (@(posedge clk) disable iff (!rst_n)
      stash_write && commit_outcome == OUT_MISS && commit_src == SRC_MEM);

  c_stash_miss_from_write_back_buffer :
  cover property (@(posedge clk) disable iff (!rst_n)
      stash_write && commit_outcome == OUT_MISS && commit_src == SRC_WBUF);

  c_stash_hit :
  cover property (@(posedge clk) disable iff (!rst_n)
      stash_write && commit_outcome == OUT_HIT);

  c_stash_self_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
      stash_write && commit_outcome == OUT_SELF_FILL);

  c_stash_merge :
  cover property (@(posedge clk) disable iff (!rst_n)
      stash_write && commit_outcome == OUT_MERGE && core_read_entry[commit_mshr]);

  // Keep the allocation of the cycle before, with its mask and its view of the ways that are on
  logic [NUM_WAYS-1:0] victim_bit;
  logic alloc_q;
  logic [NUM_WAYS-1:0] alloc_victim_q;
  logic [NUM_WAYS-1:0] alloc_mask_q;
  logic [NUM_WAYS-1:0] on_q;

  assign victim_bit = NUM_WAYS'(1) << repl_victim;

  always_ff @(posedge clk) begin
    alloc_q <= repl_advance;
    alloc_victim_q <= victim_bit;
    alloc_mask_q <= repl_mask;
    on_q <= repl_on;
  end

  // Allocate in the last cycle a leaving way is on, and in the first cycle after it
  c_way_miss_takes_leaving_way_last_cycle :
  cover property (@(posedge clk) disable iff (checks_off)
      alloc_q && |(alloc_victim_q & on_q & ~repl_on));

  c_way_miss_after_leaving_way_left :
  cover property (@(posedge clk) disable iff (checks_off)
      repl_advance && |(repl_mask & on_q & ~repl_on));

  // Allocate in the last cycle before a joining way is on, and take it in its first cycle
  c_way_miss_before_joining_way_on :
  cover property (@(posedge clk) disable iff (checks_off)
      alloc_q && |(alloc_mask_q & ~on_q & repl_on));

  c_way_miss_takes_joining_way_first_cycle :
  cover property (@(posedge clk) disable iff (checks_off)
      repl_advance && |(victim_bit & repl_on & ~on_q));

  // Write back a dirty line of a leaving way in the drain
  c_way_drain_with_dirty_line :
  cover property (@(posedge clk) disable iff (checks_off)
      commit_valid && commit_kind == OP_MAINT && commit_outcome == OUT_MAINT && commit_set_walk &&
      commit_evict && ways_filter);

  // Commit a trained fill whose discount is larger than its delta, as stage C found it
  logic discount_above_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      discount_above_q <= discount_above_delta;
    end
  end

  c_qdepth_discount_above_delta :
  cover property (@(posedge clk) disable iff (checks_off)
      commit_valid && commit_kind == OP_FILL && commit_train && discount_above_q);

endmodule

bind bw_tag_pipe bw_tag_pipe_cover #(
    .NUM_WAYS(NUM_WAYS)
) u_bw_tag_pipe_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .commit_valid      (commit_valid),
    .commit_kind       (commit.kind),
    .commit_outcome    (commit.outcome),
    .commit_way        (d_res.way),
    .commit_src        (commit.src),
    .commit_mshr       (commit.mshr),
    .commit_stash      (commit.stash),
    .commit_alloc      (d_res.mshr_alloc),
    .commit_io         (d_op.req.io),
    .commit_set_walk   (d_op.set_walk),
    .commit_evict      (d_res.evict_dirty),
    .ways_filter       (maint_filter == FILTER_WAYS),
    .fetch_valid       (fetch.valid),
    .fetch_src         (fetch.fetch.src),
    .repl_advance      (repl_advance),
    .repl_victim       (repl_victim),
    .repl_valid        (repl_valid),
    .repl_pending      (repl_pending),
    .repl_mask         (repl_mask),
    .repl_on           (repl_on),
    .repl_cost         (repl_cost),
    .hit_ahead_same_set(m_valid && m_res.state_we && m_res.outcome == OUT_HIT && d_same_set_ahead),
    .advance           (advance),
    .commit_train      (d_op.fill.info.kind == FK_TRAIN),
    .discount_above_delta(32'(u_weigh.c_discount_q) > 32'(u_weigh.c_delta_q))
);
