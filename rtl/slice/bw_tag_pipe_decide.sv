// Tag pipeline decision

module bw_tag_pipe_decide
  import bw_pkg::*;
  import bw_tag_pipe_pkg::*;
#(
    parameter  int unsigned NUM_WAYS  = 16,
    localparam int unsigned WAY_IDX_W = $clog2(NUM_WAYS)
) (
    // Op in stage D with what stage C found
    input op_t                       d_op,
    input way_state_t [NUM_WAYS-1:0] d_row,
    input logic       [NUM_WAYS-1:0] d_lookup,
    input logic       [NUM_WAYS-1:0] d_raw_match,
    input logic       [NUM_WAYS-1:0] d_syndrome_nonzero,
    input logic       [NUM_WAYS-1:0] d_uncorrectable,
    input logic                      d_same_line_ahead,
    input logic                      d_same_set_ahead,
    input logic                      d_fence_ahead,
    input logic                      d_mshr_hit,
    input logic       [  MSHR_W-1:0] d_mshr_idx,
    input logic                      d_wb_hit,
    input logic       [    WB_W-1:0] d_wb_entry,
    input logic                      d_rq_hit,
    input logic       [NUM_WAYS-1:0] d_maint_scope,

    // Settings of the running maintenance operation
    input maint_op_e           maint_op,
    input maint_filter_e       maint_filter,
    input logic   [PART_W-1:0] maint_part,

    // Tag correction state
    input logic [NUM_WAYS-1:0] fix_queued,
    input logic                fix_check,
    input logic                d_before_fix,
    input logic                fix_same_set,
    input logic [   WAY_W-1:0] fix_last_way,

    // Op one ahead, now in stage M
    input logic    ahead_valid,
    input result_t ahead,

    // Live MSHR fields
    input logic                      entry_valid,
    input logic    [     TARGET_W:0] entry_count,
    input logic    [MAX_TARGETS-1:0] entry_target_valid,
    input target_t [MAX_TARGETS-1:0] entry_targets,
    input logic                      entry_merged,

    // Victim choice and free entries
    input logic                 repl_found,
    input logic  [   WAY_W-1:0] repl_victim,
    input cost_t [NUM_WAYS-1:0] repl_cost_after,
    input logic  [    WB_W-1:0] wb_alloc_entry,
    input logic  [  MSHR_W-1:0] mshr_alloc_idx,

    output logic         [NUM_WAYS-1:0] valid_ways,
    output logic         [NUM_WAYS-1:0] hit_ways,
    output logic         [   WAY_W-1:0] fix_way,
    output logic         [  MSHR_W-1:0] mshr_idx,
    output result_t                     d_res,
    output way_state_t   [NUM_WAYS-1:0] d_new_row,
    output replay_wait_e                rq_wait,
    output logic                        fix_request,
    output logic                        tag_report,
    output logic                        tag_drop,
    output logic         [    WB_W-1:0] fetch_entry,
    output mshr_info_t                  mshr_alloc_info,
    output logic                        mshr_alloc_target_valid,
    output logic         [NUM_WAYS-1:0] maint_write,
    output logic         [   WAY_W-1:0] maint_lead_way,
    output logic                        maint_left,
    output logic         [     WAY_W:0] maint_drop_count,
    output logic         [  PART_W-1:0] maint_drop_part
);

  localparam cost_t COST_MAX = '1;

  logic [WAY_W-1:0] hit_way;
  logic ahead_alloc_same;
  logic ahead_replay_same;
  logic ahead_evict_same;
  logic mshr_live;
  logic line_order;
  logic [NUM_WAYS-1:0] error_ways;
  logic error_double;
  logic error_queued;
  logic error_fixed;
  logic error_again;
  logic full_line;
  logic whole_word_write;
  line_addr_t d_line;
  logic [WAY_IDX_W-1:0] victim;
  logic [WAY_IDX_W-1:0] fill_index;
  logic [WAY_IDX_W-1:0] fix_index;
  logic [WAY_IDX_W-1:0] ahead_index;
  logic [WAY_IDX_W-1:0] hit_index;

  // Narrow the way indices. Each access by one is guarded by a compare with NUM_WAYS, because with
  // a way count that is not a power of two Verilator writes past the end of a packed row into other
  // variables. The compare folds away at 2^n ways.
  assign d_line = d_op.line;
  assign victim = repl_victim[WAY_IDX_W-1:0];
  assign fill_index = d_op.fill.info.way[WAY_IDX_W-1:0];
  assign fix_index = fix_way[WAY_IDX_W-1:0];
  assign ahead_index = ahead.way[WAY_IDX_W-1:0];
  assign hit_index = hit_way[WAY_IDX_W-1:0];

  // Fields of the op ahead that no recheck needs
  logic unused_fields;
  assign unused_fields = ^{d_op.rq_idx, ahead};

  // Ways and hits. A way whose tags the op did not read holds no line for it.
  always_comb begin
    hit_way = '0;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      valid_ways[w] = d_row[w].valid && d_lookup[w] && !d_uncorrectable[w];
      hit_ways[w]   = valid_ways[w] && d_raw_match[w] && !d_syndrome_nonzero[w];
      if (hit_ways[w]) begin
        hit_way = WAY_W'(w);
      end
    end
  end

  // Find the lowest tag error. A pending way is skipped, because its fill writes the tag again.
  always_comb begin
    fix_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      error_ways[w] = d_op.kind != OP_FILL && d_row[w].valid && !d_row[w].pending &&
          d_syndrome_nonzero[w];
      if (error_ways[w]) begin
        fix_way = WAY_W'(w);
      end
    end
  end

  // An op that read its tags before a correction was written sees that error again, either still queued
  // or, for the op that left C with the write, just written. Neither reports it.
  assign error_queued = 32'(fix_index) < NUM_WAYS && fix_queued[fix_index];
  assign error_fixed = d_before_fix && fix_same_set && fix_last_way == fix_way;

  // Drop a way whose corrected tag reads wrong again, because a stuck bit would otherwise be corrected
  // on every pass and hold its set forever
  assign error_again = fix_check && !d_before_fix && fix_same_set && fix_last_way == fix_way;
  assign error_double = (32'(fix_index) < NUM_WAYS && d_uncorrectable[fix_index]) || error_again;
  assign tag_report = |error_ways && (error_double || (!error_fixed && !error_queued));
  assign tag_drop = |error_ways && error_double;

  // Recheck against the op one ahead. Stage C matched the MSHR file, the write-back buffer and the replay
  // queue before that op changed them.
  assign ahead_alloc_same = ahead_valid && ahead.mshr_alloc && d_same_line_ahead;
  assign ahead_replay_same = ahead_valid && ahead.outcome == OUT_REPLAY &&
      (d_same_line_ahead || d_fence_ahead) && !d_op.replay;
  assign ahead_evict_same = ahead_valid && ahead.evict_dirty && d_same_set_ahead &&
      (32'(ahead_index) < NUM_WAYS ? d_raw_match[ahead_index] : 1'b0);
  assign mshr_idx = ahead_alloc_same ? ahead.mshr : d_mshr_idx;
  assign mshr_live = ahead_alloc_same || (d_mshr_hit && entry_valid);
  assign line_order = d_rq_hit || ahead_replay_same;
  assign full_line = &d_op.req.mask;
  assign whole_word_write = whole_words(d_op.req.mask) == touched_words(d_op.req.mask);

  // Maintenance: find the ways in scope and the ways to act on
  logic [NUM_WAYS-1:0] pending_ways;
  logic [NUM_WAYS-1:0] maint_scope;
  logic [NUM_WAYS-1:0] maint_ways;
  logic [NUM_WAYS-1:0] maint_lead;
  logic [NUM_WAYS-1:0] maint_group;
  logic [NUM_WAYS-1:0] maint_drop;
  logic [NUM_WAYS-1:0] maint_done_ways;
  logic [WAY_W-1:0] maint_way;
  logic [PART_W-1:0] lead_part;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      pending_ways[w] = d_row[w].pending;
      if (!d_op.set_walk) begin
        maint_scope[w] = hit_ways[w];
      end else if (maint_filter == FILTER_PART) begin
        maint_scope[w] = valid_ways[w] && d_maint_scope[w] && d_row[w].part == maint_part;
      end else begin
        maint_scope[w] = valid_ways[w] && d_maint_scope[w];
      end
      maint_ways[w] = maint_scope[w] && (maint_op != MAINT_CLEAN || d_row[w].dirty);
    end
  end

  // Find the lead way and its partition
  always_comb begin
    maint_lead = '0;
    maint_lead_way = '0;
    lead_part  = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (maint_ways[w]) begin
        maint_lead = NUM_WAYS'(1) << w;
        maint_lead_way = WAY_W'(w);
        lead_part  = d_row[w].part;
      end
    end
  end

  // Choose the ways to write back and to drop
  always_comb begin
    maint_write = '0;
    maint_drop  = '0;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      maint_group[w] = maint_ways[w] && d_row[w].part == lead_part;
    end
    unique case (maint_op)
      MAINT_CLEAN: maint_write = maint_lead;
      MAINT_INV: maint_drop = maint_group;
      MAINT_CLEAN_INV: begin
        for (int w = NUM_WAYS - 1; w >= 0; w--) begin
          if (maint_group[w] && d_row[w].dirty) begin
            maint_write = NUM_WAYS'(1) << w;
          end
        end
        maint_drop = maint_write;
        for (int unsigned w = 0; w < NUM_WAYS; w++) begin
          if (maint_group[w] && !d_row[w].dirty) begin
            maint_drop[w] = 1'b1;
          end
        end
      end
      default: ;
    endcase
    maint_done_ways = maint_write | maint_drop;
  end

  // Name the way written back, otherwise the lead way
  always_comb begin
    maint_way = '0;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      if (|maint_write ? maint_write[w] : maint_lead[w]) begin
        maint_way = WAY_W'(w);
      end
    end
  end

  assign maint_left = |(maint_ways & ~maint_done_ways);
  assign maint_drop_count = (WAY_W + 1)'($countones(maint_drop));
  assign maint_drop_part = lead_part;

  // Decide
  always_comb begin
    d_res = '0;
    d_new_row = d_row;
    rq_wait = WAIT_LINE;
    fix_request = 1'b0;
    fetch_entry = '0;
    mshr_alloc_info = '0;
    mshr_alloc_info.line = d_line;
    mshr_alloc_info.requester = d_op.req.requester;
    mshr_alloc_info.io = d_op.req.io;
    mshr_alloc_info.snapshot = d_op.req.snapshot;
    mshr_alloc_info.part = d_op.req.part;
    mshr_alloc_info.write = d_op.kind == OP_WRITE;
    mshr_alloc_target_valid = 1'b0;

    if (d_op.kind == OP_FILL) begin
      d_res.outcome = OUT_FILL;
      d_res.src = d_op.fill.src;
      d_res.way = d_op.fill.info.way;
      d_res.mshr = d_op.fill.mshr;
      d_res.state_we = 1'b1;
      d_res.data_write = 1'b1;
      d_res.target_valid = entry_target_valid;
      d_res.targets = entry_targets;
      if (d_op.fill.info.kind != FK_KEEP) begin
        d_res.fill_cost = 1'b1;
      end
      if (32'(fill_index) < NUM_WAYS) begin
        d_new_row[fill_index].valid = 1'b1;
        d_new_row[fill_index].pending = 1'b0;
        d_new_row[fill_index].dirty = d_op.fill.info.write || entry_merged;
        if (d_op.fill.info.kind != FK_KEEP) begin
          d_new_row[fill_index].part = d_op.fill.info.part;
        end
      end
    end else if (|error_ways) begin
      // Handle one tag error and replay: drop an uncorrectable way, or wait for the corrected tag
      d_res.outcome = OUT_REPLAY;
      if (error_double) begin
        d_res.state_we = 1'b1;
        if (32'(fix_index) < NUM_WAYS) begin
          d_new_row[fix_index].valid = 1'b0;
          d_new_row[fix_index].dirty = 1'b0;
        end
        rq_wait = WAIT_LINE;
      end else if (error_queued) begin
        rq_wait = WAIT_TAG;
      end else if (error_fixed) begin
        rq_wait = WAIT_LINE;
      end else begin
        rq_wait = WAIT_TAG;
        fix_request = 1'b1;
      end
    end else if (line_order) begin
      d_res.outcome = OUT_REPLAY;
      rq_wait = WAIT_LINE;
    end else if (mshr_live) begin
      d_res.mshr = mshr_idx;
      if (d_op.kind == OP_MAINT) begin
        d_res.outcome = OUT_REPLAY;
        d_res.mshr = '0;
        rq_wait = WAIT_FILL;
      end else if (d_op.kind == OP_READ) begin
        if (entry_count < (TARGET_W + 1)'(MAX_TARGETS)) begin
          d_res.outcome = OUT_MERGE;
        end else begin
          d_res.outcome = OUT_REPLAY;
          rq_wait = WAIT_FILL;
        end
      end else begin
        d_res.outcome  = OUT_MERGE;
        d_res.fb_merge = 1'b1;
        d_res.answer   = 1'b1;
      end
    end else if (d_op.kind == OP_MAINT && d_op.set_walk && |pending_ways) begin
      // The line of a pending way is unknown until its fill
      d_res.outcome = OUT_REPLAY;
      rq_wait = WAIT_FILL;
    end else if (d_op.kind == OP_MAINT) begin
      d_res.outcome = OUT_MAINT;
      d_res.way = maint_way;
      d_res.evict_dirty = |maint_write;
      d_res.wb_entry = wb_alloc_entry;
      d_res.data_read = |maint_write;
      d_res.state_we = 1'b1;
      for (int unsigned w = 0; w < NUM_WAYS; w++) begin
        if (maint_done_ways[w]) begin
          d_new_row[w].dirty = 1'b0;
        end
        if (maint_drop[w]) begin
          d_new_row[w].valid = 1'b0;
        end
      end
    end else if (|hit_ways) begin
      d_res.way = hit_way;
      d_res.state_we = 1'b1;
      d_res.answer = 1'b1;
      if (32'(hit_index) < NUM_WAYS) begin
        if (d_row[hit_index].cost != COST_MAX) begin
          d_new_row[hit_index].cost = d_row[hit_index].cost + 1'b1;
        end
      end
      if (d_op.kind == OP_READ) begin
        d_res.outcome   = OUT_HIT;
        d_res.data_read = 1'b1;
      end else if (whole_word_write) begin
        d_res.outcome = OUT_HIT;
        d_res.data_write = 1'b1;
        if (32'(hit_index) < NUM_WAYS) begin
          d_new_row[hit_index].dirty = 1'b1;
        end
      end else begin
        // Partial word write: refetch the line through a fill buffer
        d_res.outcome = OUT_SELF_FILL;
        d_res.src = SRC_SELF;
        d_res.mshr = mshr_alloc_idx;
        d_res.mshr_alloc = 1'b1;
        d_res.data_read = 1'b1;
        d_res.fb_merge = 1'b1;
        if (32'(hit_index) < NUM_WAYS) begin
          d_new_row[hit_index].pending = 1'b1;
        end
        mshr_alloc_info.way = hit_way;
        mshr_alloc_info.kind = FK_KEEP;
        mshr_alloc_info.src = SRC_SELF;
      end
    end else if (!repl_found) begin
      d_res.outcome = OUT_REPLAY;
      rq_wait = WAIT_FILL;
    end else begin
      d_res.outcome = OUT_MISS;
      d_res.way = repl_victim;
      d_res.mshr = mshr_alloc_idx;
      d_res.mshr_alloc = 1'b1;
      if (32'(victim) < NUM_WAYS) begin
        d_res.evict = valid_ways[victim];
        d_res.evict_dirty = valid_ways[victim] && d_row[victim].dirty;
      end
      d_res.wb_entry = wb_alloc_entry;
      d_res.data_read = d_res.evict_dirty;
      d_res.state_we = 1'b1;
      for (int unsigned w = 0; w < NUM_WAYS; w++) begin
        d_new_row[w].cost = repl_cost_after[w];
      end
      if (32'(victim) < NUM_WAYS) begin
        d_new_row[victim].valid   = 1'b0;
        d_new_row[victim].dirty   = 1'b0;
        d_new_row[victim].pending = 1'b1;
      end
      if (d_op.kind == OP_WRITE && full_line) begin
        d_res.src = SRC_FULL;
      end else if (ahead_evict_same) begin
        d_res.src   = SRC_WBUF;
        fetch_entry = ahead.wb_entry;
      end else if (d_wb_hit) begin
        d_res.src   = SRC_WBUF;
        fetch_entry = d_wb_entry;
      end else begin
        d_res.src = SRC_MEM;
      end
      mshr_alloc_info.way = repl_victim;
      mshr_alloc_info.src = d_res.src;
      if (d_op.kind == OP_WRITE || d_res.src == SRC_WBUF) begin
        mshr_alloc_info.kind = FK_LOOKUP;
      end else if (d_op.req.io) begin
        mshr_alloc_info.kind = FK_IO;
      end else begin
        mshr_alloc_info.kind = FK_TRAIN;
      end
      if (d_op.kind == OP_WRITE) begin
        d_res.fb_merge = 1'b1;
        d_res.merge_complete = full_line;
        d_res.answer = 1'b1;
        mshr_alloc_info.stash = d_op.req.stash;
        mshr_alloc_info.stash_cost = d_op.req.stash_cost;
      end else begin
        mshr_alloc_target_valid = 1'b1;
      end
    end

  end

endmodule
