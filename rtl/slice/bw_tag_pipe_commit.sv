// Tag pipeline stage D commit

module bw_tag_pipe_commit
  import bw_pkg::*;
  import bw_tag_pipe_pkg::*;
#(
    parameter int unsigned NUM_WAYS = 16,
    parameter int unsigned NUM_SETS = 2048,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned WAY_IDX_W = $clog2(NUM_WAYS),
    localparam int unsigned TAG_W = LINE_ADDR_W - SET_W
) (
    input logic clk,
    input logic rst_n,

    // Op leaving D
    input logic                                         d_go,
    input op_t                                          d_op,
    input result_t                                      d_res,
    input way_state_t [ NUM_WAYS-1:0]                   d_row,
    input logic       [ NUM_WAYS-1:0][WORD_CHECK_W-1:0] d_syndrome,
    input logic       [ NUM_WAYS-1:0][       TAG_W-1:0] d_stored_tag,
    input logic       [    SET_W-1:0]                   d_set,
    input logic       [WAY_IDX_W-1:0]                   victim_way,
    input logic       [ NUM_WAYS-1:0]                   maint_write,
    input logic       [     WB_W-1:0]                   fetch_entry,
    input logic       [    WAY_W-1:0]                   fix_way,
    input logic                                         tag_report,
    input logic                                         tag_drop,
    input logic       [    WAY_W-1:0]                   maint_lead_way,
    input logic                                         maint_left,
    input logic       [      WAY_W:0]                   maint_drop_count,
    input logic       [   PART_W-1:0]                   maint_drop_part,
    input count_t                                       d_weighted,

    // Unit updates
    output target_t    op_target,
    output logic       mshr_alloc,
    output logic       mshr_add_target,
    output logic       mshr_set_merged,
    output logic       mshr_release,
    output logic       rq_enq,
    output logic       rq_release,
    output logic       wb_alloc,
    output line_addr_t wb_alloc_line,
    output logic       fetch_valid,
    output fetch_t     fetch_order,
    output logic       repl_advance,
    output logic       cls_commit_valid,
    output classify_t  cls_commit,

    // Commit record and reports
    output commit_t    commit,
    output logic       maint_done,
    output logic       maint_again,
    output line_addr_t maint_done_line,
    output slice_evt_t evt,
    output tag_err_t   tag_err
);

  line_addr_t d_line;

  assign d_line = d_op.line;

  // Mark the fields that no update or report reads
  logic unused_fields;
  assign unused_fields = ^{d_op, d_res, d_row};

  // Read target of this op
  assign op_target = '{
          tag: d_op.req.tag,
          seq: d_op.req.seq,
          words: touched_words(d_op.req.mask)
      };

  // Update the units once per op
  assign mshr_alloc = d_go && d_res.mshr_alloc;
  assign mshr_add_target = d_go && d_op.kind == OP_READ && d_res.outcome == OUT_MERGE;
  assign mshr_set_merged = d_go && d_op.kind == OP_WRITE && d_res.outcome == OUT_MERGE;
  assign mshr_release = d_go && d_op.kind == OP_FILL;
  assign rq_enq = d_go && d_res.outcome == OUT_REPLAY;
  assign rq_release = d_go && d_op.replay && d_res.outcome != OUT_REPLAY;

  assign wb_alloc = d_go && d_res.evict_dirty;
  // Select the written-back tag from the victim or the one-hot maintenance way, not from d_res.way,
  // to keep the outcome mux off the path into the write-back buffer's line compares.
  logic [TAG_W-1:0] wb_tag;
  always_comb begin
    wb_tag = 32'(victim_way) < NUM_WAYS ? d_stored_tag[victim_way] : '0;
    if (d_op.kind == OP_MAINT) begin
      wb_tag = '0;
      for (int unsigned w = 0; w < NUM_WAYS; w++) begin
        wb_tag |= maint_write[w] ? d_stored_tag[w] : '0;
      end
    end
  end

  assign wb_alloc_line = {wb_tag, d_set};

  assign fetch_valid = d_go && d_res.outcome == OUT_MISS &&
      (d_res.src == SRC_MEM || d_res.src == SRC_WBUF);
  assign fetch_order = '{
          src: d_res.src,
          mshr: d_res.mshr,
          line: d_line,
          wb_entry: fetch_entry,
          requester: d_op.req.requester
      };

  assign repl_advance = d_go && d_res.outcome == OUT_MISS;

  // Classify the fill
  assign cls_commit_valid = d_go && d_op.kind == OP_FILL;
  assign cls_commit = '{
          kind: d_op.fill.info.kind,
          line: d_op.fill.info.line,
          snapshot: d_op.fill.info.snapshot,
          now: d_op.fill.now,
          weighted: d_weighted,
          part: d_op.fill.info.part,
          stash: d_op.fill.info.stash,
          stash_cost: d_op.fill.info.stash_cost
      };

  // Commit record
  always_comb begin
    commit = '0;
    commit.kind = d_op.kind;
    commit.outcome = d_res.outcome;
    commit.src = d_op.kind == OP_MAINT ? fill_src_e'(d_op.set_walk) : d_res.src;
    commit.evict = d_res.evict_dirty;
    commit.line = d_line;
    commit.tag = d_op.kind == OP_FILL ? '0 : d_op.req.tag;
    commit.seq = d_op.kind == OP_FILL ? '0 : d_op.req.seq;
    commit.way = d_res.way;
    commit.mshr = d_res.mshr;
    commit.stash = d_op.kind == OP_FILL ? d_op.fill.info.stash :
        d_op.kind == OP_WRITE && d_op.req.stash;
  end


  // Report a maintenance op that left D with outcome maintenance
  logic maint_finish;
  assign maint_finish = d_go && d_op.kind == OP_MAINT && d_res.outcome == OUT_MAINT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_done  <= 1'b0;
      maint_again <= 1'b0;
    end else begin
      maint_done  <= maint_finish;
      maint_again <= maint_finish && maint_left;
    end
  end

  // Report the line field of the next op of a set that has ways left, with the start way above the
  // lead way, so the engine sends the report back as it is
  always_ff @(posedge clk) begin
    if (maint_finish) begin
      maint_done_line <= d_line;
      if (d_op.set_walk && maint_left) begin
        maint_done_line[SET_W+:WAY_W] <= maint_lead_way + 1'b1;
      end
    end
  end


  // Select the state and syndrome of the way in error
  logic [WAY_IDX_W-1:0] error_way;
  logic error_dirty;
  logic [PART_W-1:0] error_part;
  logic [WORD_CHECK_W-1:0] error_syndrome;

  assign error_way = fix_way[WAY_IDX_W-1:0];

  always_comb begin
    error_dirty = 1'b0;
    error_part = '0;
    error_syndrome = '0;
    if (32'(error_way) < NUM_WAYS) begin
      error_dirty = d_row[error_way].dirty;
      error_part = d_row[error_way].part;
      error_syndrome = d_syndrome[error_way];
    end
  end


  // Report the tag error that this op handles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_err <= '0;
    end else begin
      tag_err <= '0;
      if (d_go && tag_report) begin
        tag_err.corrected <= !tag_drop;
        tag_err.uncorrectable <= tag_drop;
        tag_err.dirty <= tag_drop && error_dirty;
        tag_err.set <= ERR_SET_W'(d_set);
        tag_err.way <= fix_way;
        tag_err.syndrome <= error_syndrome;
      end
    end
  end


  // Slice events
  logic [WAY_IDX_W-1:0] result_way;
  assign result_way = d_res.way[WAY_IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt <= '0;
      if (d_go && d_op.kind != OP_FILL) begin
        evt.hit <= d_res.outcome == OUT_HIT || d_res.outcome == OUT_SELF_FILL;
        evt.miss <= d_res.outcome == OUT_MISS || d_res.outcome == OUT_MERGE;
        evt.access_part <= d_op.req.part;
        evt.stash_alloc <= d_op.kind == OP_WRITE && d_op.req.stash && d_res.outcome == OUT_MISS;
        if (d_op.kind == OP_MAINT) begin
          evt.occ_dec_count <= d_res.outcome == OUT_MAINT ? maint_drop_count : '0;
          evt.occ_dec_part  <= maint_drop_part;
        end else begin
          evt.occ_dec_count <= (WAY_W + 1)'(d_res.evict);
          evt.occ_dec_part  <= 32'(result_way) < NUM_WAYS ? d_row[result_way].part : '0;
        end
        evt.occ_drop <= tag_drop;
        evt.occ_drop_part <= error_part;
      end
      if (d_go && d_op.kind == OP_FILL && d_op.fill.info.kind != FK_KEEP) begin
        evt.occ_inc <= 1'b1;
        evt.occ_inc_part <= d_op.fill.info.part;
        evt.fill_part <= d_op.fill.info.part;
      end
    end
  end


endmodule
