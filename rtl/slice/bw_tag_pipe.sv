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
    input  logic       [MAX_PARTS-1:0][MAX_WAYS-1:0] next_way_mask,
    input  way_power_t                               way_power,
    input  logic                                     cost_init_done,
    output logic                                     walk_done,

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
    output logic  [NUM_WAYS-1:0] repl_on,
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
  op_kind_e c_kind;
  logic c_replay;
  logic [RQ_W-1:0] c_rq_idx;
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
  logic [NUM_WAYS-1:0] d_on;
  logic [NUM_WAYS-1:0] d_lookup;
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

  // Tag corrections waiting for empty T slots
  logic [SET_W-1:0] fix_write_set;
  logic [WAY_W-1:0] fix_write_way;
  logic [TAG_W-1:0] fix_write_tag;
  logic [SET_W-1:0] fixed_set_q;
  logic [WAY_W-1:0] fixed_way_q;
  logic fix_pending;
  logic fix_check_q;
  logic fix_write;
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

  logic state_write;
  logic [SET_W-1:0] state_write_set;
  way_state_t [NUM_WAYS-1:0] state_write_row;


  // Stage A, arbitration and admission

  logic fill_pick;

  bw_tag_pipe_admit #(
      .NUM_SETS(NUM_SETS)
  ) u_admit (
      .clk           (clk),
      .rst_n         (rst_n),
      .hold          (hold),
      .advance       (advance),
      .walk_done     (walk_done),
      .cost_init_done(cost_init_done),
      .fix_pending   (fix_pending),
      .in_valid      (in_valid),
      .in_req        (in_req),
      .in_take       (in_take),
      .maint_valid   (maint_valid),
      .maint_req     (maint_req),
      .maint_ready   (maint_ready),
      .fill_valid    (fill.valid),
      .fill_data     (fill.fill),
      .fill_info     (fill_info),
      .fill_ready    (fill.ready),
      .fill_pick     (fill_pick),
      .rq_out_valid  (rq_out_valid),
      .rq_out_op     (rq_out_op),
      .rq_take       (rq_take),
      .rq_free       (rq_free),
      .rq_maint      (rq_maint),
      .mshr_free     (mshr_free),
      .wb_free_count (wb.free_count),
      .c_valid       (c_valid),
      .c_kind        (c_kind),
      .c_replay      (c_replay),
      .d_valid       (d_valid),
      .d_kind        (d_op.kind),
      .d_replay      (d_op.replay),
      .t_valid       (t_valid),
      .t_op          (t_op)
  );

  // Look up history for the fill
  assign cls.lookup_valid = fill_pick;
  assign cls.lookup_line  = fill_info.line;

  // Weigh the fill's delta by its depth from stage A to D
  count_t d_weighted;

  bw_tag_pipe_weigh u_weigh (
      .clk        (clk),
      .advance    (advance),
      .fill_depth (fill.fill.depth),
      .fill_weight(fill.fill.weight),
      .t_now      (t_op.fill.now),
      .t_snapshot (t_op.fill.info.snapshot),
      .d_weighted (d_weighted)
  );

  // Stages T and C, tag and state reads, compare and match

  line_addr_t c_line;
  maint_op_e maint_op;
  maint_filter_e maint_filter;
  logic [PART_W-1:0] maint_part;

  assign wb.match_valid = c_valid;
  assign wb.match_line = c_line;
  assign wb.advance = advance;

  bw_tag_pipe_lookup #(
      .NUM_WAYS(NUM_WAYS),
      .NUM_SETS(NUM_SETS)
  ) u_lookup (
      .clk               (clk),
      .rst_n             (rst_n),
      .advance           (advance),
      .next_way_mask     (next_way_mask),
      .way_power         (way_power),
      .maint_cfg         (maint_cfg),
      .maint_op          (maint_op),
      .maint_filter      (maint_filter),
      .maint_part        (maint_part),
      .walk_done         (walk_done),
      .t_valid           (t_valid),
      .t_op              (t_op),
      .fix_write         (fix_write),
      .fix_write_set     (fix_write_set),
      .fix_write_way     (fix_write_way),
      .fix_write_tag     (fix_write_tag),
      .state_write       (state_write),
      .state_write_set   (state_write_set),
      .state_write_row   (state_write_row),
      .m_set             (m_op.line[SET_W-1:0]),
      .c_valid           (c_valid),
      .c_kind            (c_kind),
      .c_replay          (c_replay),
      .c_rq_idx          (c_rq_idx),
      .c_line            (c_line),
      .m_valid           (m_valid),
      .m_state_we        (m_res.state_we),
      .m_row             (m_row),
      .e_valid           (e_valid),
      .e_state_we        (e_state_we),
      .e_row             (e_row),
      .mshr_lookup_hit   (mshr_lookup_hit),
      .mshr_lookup_idx   (mshr_lookup_idx),
      .wb_match_hit      (wb.match_hit),
      .wb_match_entry    (wb.match_entry),
      .rq_match_hit      (rq_match_hit),
      .rq_match_kept     (rq_match_kept),
      .d_valid           (d_valid),
      .d_op              (d_op),
      .d_raw_match       (d_raw_match),
      .d_syndrome_nonzero(d_syndrome_nonzero),
      .d_uncorrectable   (d_uncorrectable),
      .d_stored_tag      (d_stored_tag),
      .d_corrected_tag   (d_corrected_tag),
      .d_syndrome        (d_syndrome),
      .d_early_row       (d_early_row),
      .d_mask            (d_mask),
      .d_on              (d_on),
      .d_lookup          (d_lookup),
      .d_mask_changed    (d_mask_changed),
      .d_early_eligible  (d_early_eligible),
      .d_early_invalid   (d_early_invalid),
      .d_early_candidates(d_early_candidates),
      .d_early_minimum   (d_early_minimum),
      .d_early_decrement (d_early_decrement),
      .d_mshr_hit        (d_mshr_hit),
      .d_mshr_idx        (d_mshr_idx),
      .d_wb_hit          (d_wb_hit),
      .d_wb_entry        (d_wb_entry),
      .d_rq_hit          (d_rq_hit),
      .d_same_line_ahead (d_same_line_ahead),
      .d_same_set_ahead  (d_same_set_ahead),
      .d_before_fix      (d_before_fix),
      .d_fence_ahead     (d_fence_ahead),
      .d_maint_scope     (d_maint_scope)
  );

  // Stage D, decision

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

  assign d_set = d_op.line[SET_W-1:0];

  // Forward the row of the op one ahead. Stage C forwarded the older ones and compared the sets.
  logic d_forward;
  assign d_forward = m_valid && m_res.state_we && d_same_set_ahead;
  assign d_row = d_forward ? m_row : d_early_row;

  bw_tag_pipe_decide #(
      .NUM_WAYS(NUM_WAYS)
  ) u_decide (
      .d_op                   (d_op),
      .d_row                  (d_row),
      .d_lookup               (d_lookup),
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
      .maint_op               (maint_op),
      .maint_filter           (maint_filter),
      .maint_part             (maint_part),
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
      repl_on[w] = d_on[w];
      repl_cost[w] = d_row[w].cost;
    end
  end

  assign repl_early_ok = !d_forward && !d_mask_changed;
  assign repl_early_eligible = d_early_eligible;
  assign repl_early_invalid = d_early_invalid;
  assign repl_early_candidates = d_early_candidates;
  assign repl_early_minimum = d_early_minimum;
  assign repl_early_decrement = d_early_decrement;

  // Stage D updates, once per op
  logic d_go;
  assign d_go = d_valid && advance;
  assign fill_commit = mshr_release;
  assign fb.alloc = mshr_alloc;
  assign fb.alloc_idx = mshr_alloc_idx;


  // Commit record, unit updates and reports
  assign commit_valid = d_go;

  bw_tag_pipe_commit #(
      .NUM_WAYS(NUM_WAYS),
      .NUM_SETS(NUM_SETS)
  ) u_commit (
      .clk             (clk),
      .rst_n           (rst_n),
      .d_go            (d_go),
      .d_op            (d_op),
      .d_res           (d_res),
      .d_row           (d_row),
      .d_syndrome      (d_syndrome),
      .d_stored_tag    (d_stored_tag),
      .d_set           (d_set),
      .victim_way      (repl_victim[WAY_IDX_W-1:0]),
      .maint_write     (maint_write),
      .fetch_entry     (fetch_entry),
      .fix_way         (fix_way),
      .tag_report      (tag_report),
      .tag_drop        (tag_drop),
      .maint_lead_way  (maint_lead_way),
      .maint_left      (maint_left),
      .maint_drop_count(maint_drop_count),
      .maint_drop_part (maint_drop_part),
      .d_weighted      (d_weighted),
      .op_target       (op_target),
      .mshr_alloc      (mshr_alloc),
      .mshr_add_target (mshr_add_target),
      .mshr_set_merged (mshr_set_merged),
      .mshr_release    (mshr_release),
      .rq_enq          (rq_enq),
      .rq_release      (rq_release),
      .wb_alloc        (wb.alloc),
      .wb_alloc_line   (wb.alloc_line),
      .fetch_valid     (fetch.valid),
      .fetch_order     (fetch.fetch),
      .repl_advance    (repl_advance),
      .cls_commit_valid(cls.commit_valid),
      .cls_commit      (cls.commit),
      .commit          (commit),
      .maint_done      (maint_done),
      .maint_again     (maint_again),
      .maint_done_line (maint_done_line),
      .evt             (evt),
      .tag_err         (tag_err)
  );

  // Queue the corrected tag for the next empty T slot
  bw_tag_pipe_fix #(
      .NUM_WAYS(NUM_WAYS),
      .NUM_SETS(NUM_SETS)
  ) u_fix (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (advance),
      .t_valid      (t_valid),
      .d_go         (d_go),
      .d_kind       (d_op.kind),
      .d_set        (d_set),
      .d_before_fix (d_before_fix),
      .fix_request  (fix_request),
      .fix_way      (fix_way),
      .corrected_tag(d_corrected_tag),
      .fix_pending  (fix_pending),
      .fix_write    (fix_write),
      .write_set    (fix_write_set),
      .write_way    (fix_write_way),
      .write_tag    (fix_write_tag),
      .fix_last     (fix_last),
      .fixed_set_q  (fixed_set_q),
      .fixed_way_q  (fixed_way_q),
      .fix_check_q  (fix_check_q),
      .fix_queued   (fix_queued)
  );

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
  assign unused_ahead = ^{m_op, m_res, hit_ways, e_set, o_valid, o_state_we, o_row};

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
      .match_self_valid(c_replay),
      .match_self_idx  (c_rq_idx),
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
