// Slice tag pipeline

module bw_tag_pipe
  import bw_pkg::*;
  import bw_tag_pipe_pkg::*;
#(
    parameter int unsigned NUM_WAYS = 16,
    parameter int unsigned NUM_SETS = 2048,
    parameter int unsigned NUM_MSHRS = 48,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned WAY_IDX_W = $clog2(NUM_WAYS),
    localparam int unsigned TAG_W = LINE_ADDR_W - SET_W
) (
    input logic clk,
    input logic rst_n,

    // Way masks that take effect in the next cycle, read in stage C for the op's next cycle in D
    input logic [MAX_PARTS-1:0][MAX_WAYS-1:0] next_way_mask,
    input logic cost_init_done,
    output logic walk_done,

    // Port input FIFOs
    input  logic [NUM_PORTS-1:0] in_valid,
    input  req_t [NUM_PORTS-1:0] in_req,
    output logic [NUM_PORTS-1:0] in_take,

    // Maintenance ops
    input  maint_cfg_t maint_cfg,
    input  logic       maint_valid,
    input  maint_req_t maint_req,
    output logic       maint_ready,
    output logic       maint_done,
    output logic       maint_again,
    output line_addr_t maint_done_line,

    bw_fill_if.dst      fill,
    bw_data_if.pipe     data,
    bw_fb_if.pipe       fb,
    bw_wb_if.pipe       wb,
    bw_fetch_if.src     fetch,
    bw_classify_if.pipe cls,

    // Victim choice
    output logic  [NUM_WAYS-1:0] repl_valid,
    output logic  [NUM_WAYS-1:0] repl_pending,
    output logic  [NUM_WAYS-1:0] repl_mask,
    output cost_t [NUM_WAYS-1:0] repl_cost,
    output logic                 repl_early_ok,
    output logic  [NUM_WAYS-1:0] repl_early_eligible,
    output logic  [NUM_WAYS-1:0] repl_early_invalid,
    output logic  [NUM_WAYS-1:0] repl_early_candidates,
    output cost_t                repl_early_minimum,
    output logic                 repl_early_decrement,
    output logic                 repl_advance,
    input  logic                 repl_found,
    input  logic  [   WAY_W-1:0] repl_victim,
    input  cost_t [NUM_WAYS-1:0] repl_cost_after,

    // Output queues
    output logic [NUM_PORTS-1:0] rsp_push,
    output rsp_t [NUM_PORTS-1:0] rsp_data,
    input  logic [NUM_PORTS-1:0] rsp_space,

    output logic       commit_valid,
    output commit_t    commit,
    output slice_evt_t evt,
    output tag_err_t   tag_err,
    output data_err_t  data_err
);

  logic hold;
  logic advance;

  // Stage registers
  logic t_valid;
  op_t t_op;
  logic c_valid;
  op_t c_op;
  logic c_same_set_m;
  logic c_same_set_e;
  logic d_valid;
  op_t d_op;
  logic [NUM_WAYS-1:0] d_raw_match;
  logic [NUM_WAYS-1:0] d_syndrome_nonzero;
  logic [NUM_WAYS-1:0] d_uncorrectable;
  logic [NUM_WAYS-1:0][TAG_W-1:0] d_stored_tag;
  logic [NUM_WAYS-1:0][TAG_W-1:0] d_corrected_tag;
  logic [NUM_WAYS-1:0][WORD_CHECK_W-1:0] d_syndrome;
  way_state_t [NUM_WAYS-1:0] d_early_row;
  logic [NUM_WAYS-1:0] d_mask;
  logic d_mask_changed;
  logic [NUM_WAYS-1:0] d_early_eligible;
  logic [NUM_WAYS-1:0] d_early_invalid;
  logic [NUM_WAYS-1:0] d_early_candidates;
  cost_t d_early_minimum;
  logic d_early_decrement;
  logic d_mshr_hit;
  logic [MSHR_W-1:0] d_mshr_idx;
  logic d_wb_hit;
  logic [WB_W-1:0] d_wb_entry;
  logic d_rq_hit;
  logic d_rq_kept;
  logic d_same_line_ahead;
  logic d_same_set_ahead;
  logic d_before_fix;
  logic d_fence_ahead;
  logic [NUM_WAYS-1:0] d_maint_scope;

  // Stage M view for rechecks and forwarding
  logic m_valid;
  op_t m_op;
  result_t m_res;
  way_state_t [NUM_WAYS-1:0] m_row;
  logic e_valid;
  logic e_state_we;
  logic [SET_W-1:0] e_set;
  way_state_t [NUM_WAYS-1:0] e_row;
  logic o_valid;
  logic o_state_we;
  way_state_t [NUM_WAYS-1:0] o_row;

  // Tag corrections waiting for empty T slots. Stage A stops while any waits, so only the ops then in
  // T, C and D and the one entering T can still request one, and four entries always suffice.
  localparam int unsigned FIX_DEPTH = 4;
  logic [FIX_DEPTH-1:0] fix_valid_q;
  logic [FIX_DEPTH-1:0][SET_W-1:0] fix_set_q;
  logic [FIX_DEPTH-1:0][WAY_W-1:0] fix_way_q;
  logic [FIX_DEPTH-1:0][TAG_W-1:0] fix_tag_q;
  logic [SET_W-1:0] fixed_set_q;
  logic [WAY_W-1:0] fixed_way_q;
  logic fix_pending;
  logic fix_check_q;
  logic fix_write;
  logic fix_push;
  logic fix_last;
  logic [NUM_WAYS-1:0] fix_queued;
  logic tag_report;
  logic tag_drop;

  // Unit links
  logic [MSHR_W:0] mshr_free;
  logic mshr_lookup_hit;
  logic [MSHR_W-1:0] mshr_lookup_idx;
  mshr_info_t fill_info;
  logic [MSHR_W-1:0] entry_idx;
  logic entry_valid;
  logic [TARGET_W:0] entry_count;
  logic [MAX_TARGETS-1:0] entry_target_valid;
  target_t [MAX_TARGETS-1:0] entry_targets;
  logic entry_merged;
  logic mshr_alloc;
  mshr_info_t mshr_alloc_info;
  logic mshr_alloc_target_valid;
  target_t op_target;
  logic [MSHR_W-1:0] mshr_alloc_idx;
  logic mshr_add_target;
  logic mshr_set_merged;
  logic mshr_release;

  logic [RQ_W:0] rq_free;
  logic [RQ_W:0] rq_maint;
  logic rq_match_hit;
  logic rq_match_kept;
  logic rq_enq;
  replay_wait_e rq_wait;
  logic rq_release;
  logic rq_out_valid;
  op_t rq_out_op;
  logic rq_take;
  logic fill_commit;

  logic [NUM_WAYS-1:0] tag_raw_match;
  logic [NUM_WAYS-1:0] tag_syndrome_nonzero;
  logic [NUM_WAYS-1:0] tag_uncorrectable;
  logic [NUM_WAYS-1:0][TAG_W-1:0] tag_stored;
  logic [NUM_WAYS-1:0][TAG_W-1:0] tag_corrected;
  logic [NUM_WAYS-1:0][WORD_CHECK_W-1:0] tag_syndrome;
  way_state_t [NUM_WAYS-1:0] state_read_row;
  logic state_write;
  logic [SET_W-1:0] state_write_set;
  way_state_t [NUM_WAYS-1:0] state_write_row;


  // Stage A, arbitration and admission

  logic [1:0] reserved_all;
  logic [1:0] reserved_new;
  logic admit_replay;
  logic admit_new;
  logic a_block;
  logic pick_fill;
  logic pick_replay;
  logic pick_new;
  localparam int unsigned SOURCES = NUM_PORTS + 1;
  logic [SOURCES-1:0] source_grant;
  logic [$clog2(SOURCES)-1:0] source_idx;
  logic [NUM_PORTS-1:0] port_grant;
  logic [PORT_W-1:0] port_idx;
  op_t a_op;

  logic t_reserves;
  logic c_reserves;
  logic d_reserves;

  // Count reservations of ops in T, C and D
  assign t_reserves = t_valid && t_op.kind != OP_FILL;
  assign c_reserves = c_valid && c_op.kind != OP_FILL;
  assign d_reserves = d_valid && d_op.kind != OP_FILL;
  assign reserved_all = 2'(t_reserves) + 2'(c_reserves) + 2'(d_reserves);
  assign reserved_new = 2'(t_reserves && !t_op.replay) + 2'(c_reserves && !c_op.replay) +
      2'(d_reserves && !d_op.replay);
  assign admit_replay = mshr_free > (MSHR_W + 1)'(reserved_all) &&
      wb.free_count > (WB_W + 1)'(reserved_all);
  assign admit_new = admit_replay && rq_free > (RQ_W + 1)'(reserved_new);

  // Let maintenance ops hold at most four replay-queue slots, so that port requests always have the
  // other four
  localparam int unsigned MAINT_SLOTS = RQ_DEPTH - 4;
  logic [1:0] reserved_maint;
  logic maint_room;
  logic admit_maint;
  logic admit_port;

  assign reserved_maint = 2'(t_reserves && !t_op.replay && t_op.kind == OP_MAINT) +
      2'(c_reserves && !c_op.replay && c_op.kind == OP_MAINT) +
      2'(d_reserves && !d_op.replay && d_op.kind == OP_MAINT);
  assign maint_room = rq_maint + (RQ_W + 1)'(reserved_maint) < (RQ_W + 1)'(MAINT_SLOTS);
  assign admit_maint = admit_new && maint_room;

  // Keep the last free slot for a waiting maintenance op. Port requests that wait for ways of a busy
  // set would otherwise take every slot as it frees and hold the walk back for as long as they come.
  assign admit_port = admit_new &&
      rq_free > (RQ_W + 1)'(reserved_new) + (RQ_W + 1)'(maint_valid && maint_room);

  // Pick fills, then replays, then new requests
  assign a_block = hold || !walk_done || !cost_init_done || fix_pending;
  assign pick_fill = !a_block && fill.valid;
  assign pick_replay = !a_block && !fill.valid && rq_out_valid && admit_replay;
  assign pick_new = !a_block && !fill.valid && !rq_out_valid &&
      ((|in_valid && admit_port) || (maint_valid && admit_maint));

  // Round-robin over the ports, with maintenance ops in the last slot
  bw_rr_arb #(
      .N(SOURCES)
  ) u_port_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      ({maint_valid && admit_maint, in_valid & {NUM_PORTS{admit_port}}}),
      .take     (pick_new),
      .grant    (source_grant),
      .grant_idx(source_idx)
  );
  assign port_grant = source_grant[NUM_PORTS-1:0];
  assign port_idx = source_idx[PORT_W-1:0];

  assign fill.ready = !a_block;
  assign rq_take = pick_replay;
  assign in_take = pick_new ? port_grant : '0;
  assign maint_ready = pick_new && source_grant[NUM_PORTS];

  // Build the op
  always_comb begin
    a_op = '0;
    if (pick_fill) begin
      a_op.kind = OP_FILL;
      a_op.fill.mshr = fill.fill.mshr;
      a_op.fill.src = fill.fill.src;
      a_op.fill.now = fill.fill.now;
      a_op.fill.err = fill.fill.err;
      a_op.fill.info = fill_info;
      a_op.line = fill_info.line;
    end else if (pick_replay) begin
      a_op = rq_out_op;
    end else if (source_grant[NUM_PORTS]) begin
      a_op.kind = OP_MAINT;
      a_op.set_walk = maint_req.set_walk;
      a_op.line = maint_req.set_walk ? LINE_ADDR_W'(maint_req.line[SET_W+WAY_W-1:0]) :
          maint_req.line;
    end else begin
      a_op.kind = in_req[port_idx].write ? OP_WRITE : OP_READ;
      a_op.req  = in_req[port_idx];
      a_op.line = in_req[port_idx].line;
    end
  end

  // Look up history for the fill
  assign cls.lookup_valid = pick_fill;
  assign cls.lookup_line  = fill_info.line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t_valid <= 1'b0;
    end else if (advance) begin
      t_valid <= pick_fill || pick_replay || pick_new;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      t_op <= a_op;
    end
  end

  // Stage T, tag and state reads, fill tag write

  logic [SET_W-1:0] t_set;
  logic tag_read;
  logic tag_write;

  assign t_set = t_op.line[SET_W-1:0];
  assign fix_write = fix_pending && !t_valid && advance;
  assign tag_read = t_valid && advance && t_op.kind != OP_FILL;
  assign tag_write = (t_valid && advance && t_op.kind == OP_FILL) || fix_write;

  bw_tag_pipe_tags #(
      .NUM_WAYS(NUM_WAYS),
      .NUM_SETS(NUM_SETS)
  ) u_tags (
      .clk             (clk),
      .read            (tag_read),
      .write           (tag_write),
      .set             (fix_write ? fix_set_q[0] : t_set),
      .write_way       (fix_write ? fix_way_q[0] : t_op.fill.info.way),
      .write_tag       (fix_write ? fix_tag_q[0] : t_op.line[LINE_ADDR_W-1:SET_W]),
      .compare_tag     (c_op.line[LINE_ADDR_W-1:SET_W]),
      .raw_match       (tag_raw_match),
      .syndrome_nonzero(tag_syndrome_nonzero),
      .uncorrectable   (tag_uncorrectable),
      .stored_tag      (tag_stored),
      .corrected_tag   (tag_corrected),
      .syndrome        (tag_syndrome)
  );

  bw_tag_pipe_state #(
      .NUM_WAYS(NUM_WAYS),
      .NUM_SETS(NUM_SETS)
  ) u_state (
      .clk      (clk),
      .rst_n    (rst_n),
      .walk_done(walk_done),
      .read     (t_valid && advance),
      .read_set (t_set),
      .read_row (state_read_row),
      .write    (state_write),
      .write_set(state_write_set),
      .write_row(state_write_row)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else if (advance) begin
      c_valid <= t_valid;
    end
  end

  // Compare sets with the ops that will be in M and E while this op is in C
  always_ff @(posedge clk) begin
    if (advance) begin
      c_op <= t_op;
      c_same_set_m <= d_op.line[SET_W-1:0] == t_set;
      c_same_set_e <= m_op.line[SET_W-1:0] == t_set;
    end
  end

  // Stage C, compare and match

  line_addr_t c_line;
  logic [SET_W-1:0] c_set;
  way_state_t [NUM_WAYS-1:0] c_row;
  logic [NUM_WAYS-1:0] c_mask;
  logic [NUM_WAYS-1:0] c_valid_ways;
  logic [NUM_WAYS-1:0] c_pending_ways;
  cost_t [NUM_WAYS-1:0] c_cost;
  logic [NUM_WAYS-1:0] c_eligible;
  logic [NUM_WAYS-1:0] c_eligible_invalid;
  logic [NUM_WAYS-1:0] c_candidates;
  cost_t c_minimum;
  logic c_decrement;
  logic [NUM_WAYS-1:0] d_next_mask;

  assign c_line = c_op.line;
  assign c_set = c_line[SET_W-1:0];
  assign wb.match_line = c_line;

  // Register the maintenance settings, so that C and D start from local flops. The settings hold
  // still while ops flow, and an op reaches C two cycles after A, so the copy is current there.
  maint_cfg_t maint_cfg_q;

  always_ff @(posedge clk) begin
    maint_cfg_q <= maint_cfg;
  end

  // Compare the stored line of each way with the range of a set walk, and drop the ways below its
  // start way. D only reads the result, because these compares would not fit in D.
  line_addr_t [NUM_WAYS-1:0] c_way_line;
  logic [NUM_WAYS-1:0] c_maint_scope;
  logic [WAY_W-1:0] c_start_way;

  assign c_start_way = c_line[SET_W+:WAY_W];

  always_comb begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      c_way_line[w] = {tag_stored[w], c_line[SET_W-1:0]};
      c_maint_scope[w] = WAY_W'(w) >= c_start_way && (maint_cfg_q.filter != FILTER_RANGE ||
          (c_way_line[w] >= maint_cfg_q.first && c_way_line[w] <= maint_cfg_q.last));
    end
  end

  // Forward rows written after this op's read, except that of the op now in D. The op in E wrote
  // during the read and the RAM returned its old row. The op in D is forwarded in stage D. Stage T
  // compared the sets.
  always_comb begin
    c_row = state_read_row;
    if (e_valid && e_state_we && c_same_set_e) begin
      c_row = e_row;
    end
    if (m_valid && m_res.state_we && c_same_set_m) begin
      c_row = m_row;
    end
  end

  // Sort the ways for victim choice ahead of stage D, with the mask that D will see. Stage D takes
  // this sort unless the op ahead changes the row or the mask changes while the op waits in D.
  assign c_mask = next_way_mask[c_op.req.part][NUM_WAYS-1:0];

  always_comb begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      c_valid_ways[w] = c_row[w].valid;
      c_pending_ways[w] = c_row[w].pending;
      c_cost[w] = c_row[w].cost;
    end
  end

  bw_repl_eligible #(
      .NUM_WAYS(NUM_WAYS)
  ) u_early (
      .valid           (c_valid_ways),
      .pending         (c_pending_ways),
      .mask            (c_mask),
      .cost            (c_cost),
      .eligible        (c_eligible),
      .eligible_invalid(c_eligible_invalid),
      .candidates      (c_candidates),
      .minimum         (c_minimum),
      .decrement       (c_decrement)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else if (advance) begin
      d_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      d_op <= c_op;
      d_raw_match <= tag_raw_match;
      d_syndrome_nonzero <= tag_syndrome_nonzero;
      d_uncorrectable <= tag_uncorrectable;
      d_stored_tag <= tag_stored;
      d_corrected_tag <= tag_corrected;
      d_syndrome <= tag_syndrome;
      d_early_row <= c_row;
      d_early_eligible <= c_eligible;
      d_early_invalid <= c_eligible_invalid;
      d_early_candidates <= c_candidates;
      d_early_minimum <= c_minimum;
      d_early_decrement <= c_decrement;
      d_mshr_hit <= mshr_lookup_hit && !c_op.set_walk;
      d_mshr_idx <= mshr_lookup_idx;
      d_wb_hit <= wb.match_hit && !c_op.set_walk;
      d_wb_entry <= wb.match_entry;
      d_same_line_ahead <= d_valid && d_op.line == c_line && !d_op.set_walk && !c_op.set_walk;
      d_same_set_ahead <= d_valid && d_op.line[SET_W-1:0] == c_set;
      d_fence_ahead <= d_valid && d_op.set_walk && !c_op.set_walk &&
          d_op.line[SET_W-1:0] == c_set;
      d_maint_scope <= c_maint_scope;
    end
  end

  // Drop a replay-queue match whose entry left in the op's C cycle once the op waits in D, because
  // line order counts a commit only up to the cycle before the decision
  always_ff @(posedge clk) begin
    if (advance) begin
      d_rq_hit  <= rq_match_hit && !c_op.set_walk;
      d_rq_kept <= rq_match_kept && !c_op.set_walk;
    end else begin
      d_rq_hit <= d_rq_kept;
    end
  end

  // Follow the mask of the op in D while it waits, and note a change
  assign d_next_mask = next_way_mask[d_op.req.part][NUM_WAYS-1:0];

  always_ff @(posedge clk) begin
    if (advance) begin
      d_mask <= c_mask;
    end else begin
      d_mask <= d_next_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_mask_changed <= 1'b0;
    end else if (advance) begin
      d_mask_changed <= 1'b0;
    end else if (d_next_mask != d_mask) begin
      d_mask_changed <= 1'b1;
    end
  end

  // Mark the op that read its tags before the correction written now
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_before_fix <= 1'b0;
    end else if (advance) begin
      d_before_fix <= fix_write;
    end
  end

  // Stage D, decision

  line_addr_t d_line;
  logic [SET_W-1:0] d_set;
  way_state_t [NUM_WAYS-1:0] d_row;
  logic [NUM_WAYS-1:0] valid_ways;
  logic [NUM_WAYS-1:0] hit_ways;
  logic [WAY_W-1:0] fix_way;
  logic [MSHR_W-1:0] mshr_idx;
  result_t d_res;
  way_state_t [NUM_WAYS-1:0] d_new_row;
  logic fix_request;
  logic [WB_W-1:0] fetch_entry;
  logic [NUM_WAYS-1:0] maint_write;
  logic [WAY_W-1:0] maint_lead_way;
  logic maint_left;
  logic [WAY_W:0] maint_drop_count;
  logic [PART_W-1:0] maint_drop_part;

  assign d_line = d_op.line;
  assign d_set  = d_line[SET_W-1:0];

  // Forward the row of the op one ahead. Stage C forwarded the older ones and compared the sets.
  logic d_forward;
  assign d_forward = m_valid && m_res.state_we && d_same_set_ahead;
  assign d_row = d_forward ? m_row : d_early_row;

  bw_tag_pipe_decide #(
      .NUM_WAYS(NUM_WAYS)
  ) u_decide (
      .d_op                   (d_op),
      .d_row                  (d_row),
      .d_raw_match            (d_raw_match),
      .d_syndrome_nonzero     (d_syndrome_nonzero),
      .d_uncorrectable        (d_uncorrectable),
      .d_same_line_ahead      (d_same_line_ahead),
      .d_same_set_ahead       (d_same_set_ahead),
      .d_fence_ahead          (d_fence_ahead),
      .d_mshr_hit             (d_mshr_hit),
      .d_mshr_idx             (d_mshr_idx),
      .d_wb_hit               (d_wb_hit && wb.findable[d_wb_entry]),
      .d_wb_entry             (d_wb_entry),
      .d_rq_hit               (d_rq_hit),
      .d_maint_scope          (d_maint_scope),
      .maint_op               (maint_cfg_q.op),
      .maint_filter           (maint_cfg_q.filter),
      .maint_part             (maint_cfg_q.part),
      .fix_queued             (fix_queued),
      .fix_check              (fix_check_q),
      .d_before_fix           (d_before_fix),
      .fix_same_set           (fixed_set_q == d_set),
      .fix_last_way           (fixed_way_q),
      .ahead_valid            (m_valid),
      .ahead                  (m_res),
      .entry_valid            (entry_valid),
      .entry_count            (entry_count),
      .entry_target_valid     (entry_target_valid),
      .entry_targets          (entry_targets),
      .entry_merged           (entry_merged),
      .repl_found             (repl_found),
      .repl_victim            (repl_victim),
      .repl_cost_after        (repl_cost_after),
      .wb_alloc_entry         (wb.alloc_entry),
      .mshr_alloc_idx         (mshr_alloc_idx),
      .valid_ways             (valid_ways),
      .hit_ways               (hit_ways),
      .fix_way                (fix_way),
      .mshr_idx               (mshr_idx),
      .d_res                  (d_res),
      .d_new_row              (d_new_row),
      .rq_wait                (rq_wait),
      .fix_request            (fix_request),
      .tag_report             (tag_report),
      .tag_drop               (tag_drop),
      .fetch_entry            (fetch_entry),
      .mshr_alloc_info        (mshr_alloc_info),
      .mshr_alloc_target_valid(mshr_alloc_target_valid),
      .maint_write            (maint_write),
      .maint_lead_way         (maint_lead_way),
      .maint_left             (maint_left),
      .maint_drop_count       (maint_drop_count),
      .maint_drop_part        (maint_drop_part)
  );
  assign entry_idx = d_op.kind == OP_FILL ? d_op.fill.mshr : mshr_idx;

  // Victim choice inputs
  always_comb begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      repl_valid[w] = valid_ways[w];
      repl_pending[w] = d_row[w].pending;
      repl_mask[w] = d_mask[w];
      repl_cost[w] = d_row[w].cost;
    end
  end

  assign repl_early_ok = !d_forward && !d_mask_changed;
  assign repl_early_eligible = d_early_eligible;
  assign repl_early_invalid = d_early_invalid;
  assign repl_early_candidates = d_early_candidates;
  assign repl_early_minimum = d_early_minimum;
  assign repl_early_decrement = d_early_decrement;

  // Read target of this op
  assign op_target = '{
          tag: d_op.req.tag,
          seq: d_op.req.seq,
          words: touched_words(d_op.req.mask)
      };

  // Stage D updates, once per op
  logic d_go;
  assign d_go = d_valid && advance;
  assign mshr_alloc = d_go && d_res.mshr_alloc;
  assign mshr_add_target = d_go && d_op.kind == OP_READ && d_res.outcome == OUT_MERGE;
  assign mshr_set_merged = d_go && d_op.kind == OP_WRITE && d_res.outcome == OUT_MERGE;
  assign mshr_release = d_go && d_op.kind == OP_FILL;
  assign fill_commit = mshr_release;
  assign rq_enq = d_go && d_res.outcome == OUT_REPLAY;
  assign rq_release = d_go && d_op.replay && d_res.outcome != OUT_REPLAY;

  assign fb.alloc = mshr_alloc;
  assign fb.alloc_idx = mshr_alloc_idx;

  assign wb.alloc = d_go && d_res.evict_dirty;
  // Select the written-back tag from the victim or the one-hot maintenance way, not from d_res.way,
  // to keep the outcome mux off the path into the write-back buffer's line compares.
  logic [TAG_W-1:0] wb_tag;
  logic [WAY_IDX_W-1:0] victim_index;

  assign victim_index = repl_victim[WAY_IDX_W-1:0];

  always_comb begin
    wb_tag = 32'(victim_index) < NUM_WAYS ? d_stored_tag[victim_index] : '0;
    if (d_op.kind == OP_MAINT) begin
      wb_tag = '0;
      for (int unsigned w = 0; w < NUM_WAYS; w++) begin
        wb_tag |= maint_write[w] ? d_stored_tag[w] : '0;
      end
    end
  end

  assign wb.alloc_line = {wb_tag, d_set};

  assign fetch.valid = d_go && d_res.outcome == OUT_MISS &&
      (d_res.src == SRC_MEM || d_res.src == SRC_WBUF);
  assign fetch.fetch = '{
          src: d_res.src,
          mshr: d_res.mshr,
          line: d_line,
          wb_entry: fetch_entry,
          requester: d_op.req.requester
      };

  assign repl_advance = d_go && d_res.outcome == OUT_MISS;

  // Classify the fill
  assign cls.commit_valid = d_go && d_op.kind == OP_FILL;
  assign cls.commit = '{
          kind: d_op.fill.info.kind,
          line: d_op.fill.info.line,
          snapshot: d_op.fill.info.snapshot,
          now: d_op.fill.now,
          part: d_op.fill.info.part
      };

  // Commit record
  assign commit_valid = d_go;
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

  // Select the state, syndrome and corrected tag of the way in error
  logic [WAY_IDX_W-1:0] error_way;
  logic error_dirty;
  logic [PART_W-1:0] error_part;
  logic [WORD_CHECK_W-1:0] error_syndrome;
  logic [TAG_W-1:0] error_corrected_tag;

  assign error_way = fix_way[WAY_IDX_W-1:0];

  always_comb begin
    error_dirty = 1'b0;
    error_part = '0;
    error_syndrome = '0;
    error_corrected_tag = '0;
    if (32'(error_way) < NUM_WAYS) begin
      error_dirty = d_row[error_way].dirty;
      error_part = d_row[error_way].part;
      error_syndrome = d_syndrome[error_way];
      error_corrected_tag = d_corrected_tag[error_way];
    end
  end

  // Queue a tag correction. Stage A stops issuing while one waits, so each write gets the next empty T
  // slot before any later fill can write that way.
  assign fix_pending = fix_valid_q[0];
  assign fix_push = d_go && fix_request;

  logic [FIX_DEPTH-1:0] fix_valid_next;
  logic [FIX_DEPTH-1:0][SET_W-1:0] fix_set_next;
  logic [FIX_DEPTH-1:0][WAY_W-1:0] fix_way_next;
  logic [FIX_DEPTH-1:0][TAG_W-1:0] fix_tag_next;
  logic fix_placed;

  always_comb begin
    fix_valid_next = fix_valid_q;
    fix_set_next = fix_set_q;
    fix_way_next = fix_way_q;
    fix_tag_next = fix_tag_q;

    // Shift out the written head
    if (fix_write) begin
      fix_valid_next = fix_valid_q >> 1;
      for (int unsigned i = 0; i + 1 < FIX_DEPTH; i++) begin
        fix_set_next[i] = fix_set_q[i+1];
        fix_way_next[i] = fix_way_q[i+1];
        fix_tag_next[i] = fix_tag_q[i+1];
      end
    end

    // Append the new correction
    fix_placed = 1'b0;
    for (int unsigned i = 0; i < FIX_DEPTH; i++) begin
      if (fix_push && !fix_placed && !fix_valid_next[i]) begin
        fix_placed = 1'b1;
        fix_valid_next[i] = 1'b1;
        fix_set_next[i] = d_set;
        fix_way_next[i] = fix_way;
        fix_tag_next[i] = error_corrected_tag;
      end
    end
  end

  // Check the last corrected way at the next op of its set that reads the tags after the write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fix_check_q <= 1'b0;
    end else if (fix_write) begin
      fix_check_q <= 1'b1;
    end else if (d_go && d_op.kind != OP_FILL &&
                 (fix_request || (d_set == fixed_set_q && !d_before_fix))) begin
      fix_check_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fix_valid_q <= '0;
    end else begin
      fix_valid_q <= fix_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    fix_set_q <= fix_set_next;
    fix_way_q <= fix_way_next;
    fix_tag_q <= fix_tag_next;
    if (fix_write) begin
      fixed_set_q <= fix_set_q[0];
      fixed_way_q <= fix_way_q[0];
    end
  end

  // Wake the waiting ops with the write that empties the queue, so that none reads a tag still queued
  assign fix_last = fix_write && !fix_valid_q[1] && !fix_push;

  // Mark the ways of the op's set whose correction is queued
  always_comb begin
    fix_queued = '0;
    for (int unsigned i = 0; i < FIX_DEPTH; i++) begin
      if (fix_valid_q[i] && fix_set_q[i] == d_set && 32'(fix_way_q[i]) < NUM_WAYS) begin
        fix_queued[fix_way_q[i][WAY_IDX_W-1:0]] = 1'b1;
      end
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
        tag_err.set <= 16'(d_set);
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

  // Stages M, E and O

  bw_tag_pipe_back #(
      .NUM_WAYS(NUM_WAYS),
      .NUM_SETS(NUM_SETS)
  ) u_back (
      .clk            (clk),
      .rst_n          (rst_n),
      .advance        (advance),
      .hold           (hold),
      .d_valid        (d_valid),
      .d_op           (d_op),
      .d_res          (d_res),
      .d_row          (d_new_row),
      .m_valid        (m_valid),
      .m_op           (m_op),
      .m_res          (m_res),
      .m_row          (m_row),
      .e_valid        (e_valid),
      .e_state_we     (e_state_we),
      .e_set          (e_set),
      .e_row          (e_row),
      .o_valid        (o_valid),
      .o_state_we     (o_state_we),
      .o_row          (o_row),
      .state_write    (state_write),
      .state_write_set(state_write_set),
      .state_write_row(state_write_row),
      .fill_cost      (cls.cost),
      .data           (data),
      .fb             (fb),
      .wb             (wb),
      .rsp_push       (rsp_push),
      .rsp_data       (rsp_data),
      .rsp_space      (rsp_space),
      .data_err       (data_err)
  );

  assign advance = !hold;

  // Fields of the op ahead that no recheck needs
  logic unused_ahead;
  assign unused_ahead = ^{m_op, m_res, source_idx, hit_ways, e_set, o_valid, o_state_we, o_row};

  // MSHR file and replay queue

  bw_mshr #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_mshr (
      .clk               (clk),
      .rst_n             (rst_n),
      .free_count        (mshr_free),
      .lookup_line       (c_line),
      .lookup_hit        (mshr_lookup_hit),
      .lookup_idx        (mshr_lookup_idx),
      .info_idx          (fill.fill.mshr),
      .info              (fill_info),
      .entry_idx         (entry_idx),
      .entry_valid       (entry_valid),
      .entry_count       (entry_count),
      .entry_target_valid(entry_target_valid),
      .entry_targets     (entry_targets),
      .entry_merged      (entry_merged),
      .alloc             (mshr_alloc),
      .alloc_info        (mshr_alloc_info),
      .alloc_target_valid(mshr_alloc_target_valid),
      .alloc_target      (op_target),
      .alloc_idx         (mshr_alloc_idx),
      .add_target        (mshr_add_target),
      .add_idx           (mshr_idx),
      .add_data          (op_target),
      .set_merged        (mshr_set_merged),
      .merged_idx        (mshr_idx),
      .release_valid     (mshr_release),
      .release_idx       (d_op.fill.mshr)
  );

  bw_replay_q #(
      .DEPTH(RQ_DEPTH),
      .SET_W(SET_W)
  ) u_replay_q (
      .clk             (clk),
      .rst_n           (rst_n),
      .free_count      (rq_free),
      .maint_count     (rq_maint),
      .match_line      (c_line),
      .match_self_valid(c_op.replay),
      .match_self_idx  (c_op.rq_idx),
      .match_hit       (rq_match_hit),
      .match_kept      (rq_match_kept),
      .enq_valid       (rq_enq),
      .enq_op          (d_op),
      .enq_wait        (rq_wait),
      .release_valid   (rq_release),
      .release_idx     (d_op.rq_idx),
      .fill_commit     (fill_commit),
      .fill_set        (d_set),
      .tag_fixed       (fix_last),
      .out_valid       (rq_out_valid),
      .out_op          (rq_out_op),
      .out_take        (rq_take)
  );

endmodule
