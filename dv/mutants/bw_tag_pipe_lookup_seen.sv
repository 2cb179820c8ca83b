// Tag lookup as stage D and victim choice read it

module bw_tag_pipe_lookup_seen
  import bw_pkg::*;
  import bw_tag_pipe_pkg::*;
#(
    parameter int unsigned NUM_WAYS = 16,
    parameter int unsigned NUM_SETS = 2048,
    localparam int unsigned SET_W = $clog2(NUM_SETS),
    localparam int unsigned TAG_W = LINE_ADDR_W - SET_W
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input  logic          [MAX_PARTS-1:0][MAX_WAYS-1:0] next_way_mask,
    input  way_power_t                                  way_power,
    input  maint_cfg_t                                  maint_cfg,
    output maint_op_e                                   maint_op,
    output maint_filter_e                               maint_filter,
    output logic          [   PART_W-1:0]               maint_part,

    output logic walk_done,

    input logic t_valid,
    input op_t  t_op,

    input logic                      fix_write,
    input logic       [   SET_W-1:0] fix_write_set,
    input logic       [   WAY_W-1:0] fix_write_way,
    input logic       [   TAG_W-1:0] fix_write_tag,
    input logic                      state_write,
    input logic       [   SET_W-1:0] state_write_set,
    input way_state_t [NUM_WAYS-1:0] state_write_row,

    output logic                  c_valid,
    output op_kind_e              c_kind,
    output logic                  c_replay,
    output logic       [RQ_W-1:0] c_rq_idx,
    output line_addr_t            c_line,

    input logic       [   SET_W-1:0] m_set,
    input logic                      m_valid,
    input result_t                   m_res,
    input way_state_t [NUM_WAYS-1:0] m_row,
    input logic                      e_valid,
    input logic                      e_state_we,
    input way_state_t [NUM_WAYS-1:0] e_row,

    input logic              mshr_lookup_hit,
    input logic [MSHR_W-1:0] mshr_lookup_idx,
    input logic              wb_match_hit,
    input logic [  WB_W-1:0] wb_match_entry,
    input logic              rq_match_hit,
    input logic              rq_match_kept,

    // Stage D registers that the decision reads directly
    output logic                                        d_valid,
    output op_t                                         d_op,
    output logic       [NUM_WAYS-1:0]                   d_raw_match,
    output logic       [NUM_WAYS-1:0]                   d_syndrome_nonzero,
    output logic       [NUM_WAYS-1:0]                   d_uncorrectable,
    output logic       [NUM_WAYS-1:0][       TAG_W-1:0] d_stored_tag,
    output logic       [NUM_WAYS-1:0][       TAG_W-1:0] d_corrected_tag,
    output logic       [NUM_WAYS-1:0][WORD_CHECK_W-1:0] d_syndrome,
    output way_state_t [NUM_WAYS-1:0]                   d_early_row,
    output logic       [NUM_WAYS-1:0]                   d_mask,
    output logic       [NUM_WAYS-1:0]                   d_on,
    output logic       [NUM_WAYS-1:0]                   d_lookup,
    output logic                                        d_mask_changed,
    output logic                                        d_mshr_hit,
    output logic       [  MSHR_W-1:0]                   d_mshr_idx,
    output logic                                        d_wb_hit,
    output logic       [    WB_W-1:0]                   d_wb_entry,
    output logic                                        d_rq_hit,
    output logic                                        d_same_line_ahead,
    output logic                                        d_same_set_ahead,
    output logic                                        d_before_fix,
    output logic                                        d_fence_ahead,
    output logic       [NUM_WAYS-1:0]                   d_maint_scope,

    // Rest of the pipeline around the decision
    input logic [NUM_WAYS-1:0] fix_queued,
    input logic fix_check,
    input logic fix_same_set,
    input logic [WAY_W-1:0] fix_last_way,
    input logic [WB_ENTRIES-1:0] wb_findable,
    input logic entry_valid,
    input logic [TARGET_W:0] entry_count,
    input logic [MAX_TARGETS-1:0] entry_target_valid,
    input target_t [MAX_TARGETS-1:0] entry_targets,
    input logic entry_merged,
    input logic [WB_W-1:0] wb_alloc_entry,
    input logic [MSHR_W-1:0] mshr_alloc_idx,
    input logic repl_rst_n,
    input logic repl_advance,

    // Decision
    output logic [NUM_WAYS-1:0] valid_ways,
    output logic [NUM_WAYS-1:0] hit_ways,
    output logic [WAY_W-1:0] fix_way,
    output logic [MSHR_W-1:0] mshr_idx,
    output result_t d_res,
    output way_state_t [NUM_WAYS-1:0] d_new_row,
    output replay_wait_e rq_wait,
    output logic fix_request,
    output logic tag_report,
    output logic tag_drop,
    output logic [WB_W-1:0] fetch_entry,
    output mshr_info_t mshr_alloc_info,
    output logic mshr_alloc_target_valid,
    output logic [NUM_WAYS-1:0] maint_write,
    output logic [WAY_W-1:0] maint_lead_way,
    output logic maint_left,
    output logic [WAY_W:0] maint_drop_count,
    output logic [PART_W-1:0] maint_drop_part,

    // Victim choice
    output logic repl_found,
    output logic [WAY_W-1:0] repl_victim,
    output logic repl_victim_valid,
    output cost_t [NUM_WAYS-1:0] repl_cost_after,
    output logic [LFSR_W-1:0] repl_lfsr
);

  logic [NUM_WAYS-1:0] d_early_eligible;
  logic [NUM_WAYS-1:0] d_early_invalid;
  logic [NUM_WAYS-1:0] d_early_candidates;
  cost_t d_early_minimum;
  logic d_early_decrement;

  // Hold every way shut down and out of use through reset, as the way power controller does, so
  // that the tag RAMs start from a shutdown. Stage T holds no op in reset or before the state walk
  // ends, so no op reads a row that the walk has not cleared.
  way_power_t lookup_power;
  logic lookup_t_valid;

  always_comb begin
    lookup_power = way_power;
    if (!rst_n) begin
      lookup_power = '{lookup: '0, eligible: '0, shutdown: '1};
    end
  end

  assign lookup_t_valid = t_valid && rst_n && walk_done;

  bw_tag_pipe_lookup #(
      .NUM_WAYS(NUM_WAYS),
      .NUM_SETS(NUM_SETS)
  ) u_lookup (
      .clk               (clk),
      .rst_n             (rst_n),
      .advance           (advance),
      .next_way_mask     (next_way_mask),
      .way_power         (lookup_power),
      .maint_cfg         (maint_cfg),
      .maint_op          (maint_op),
      .maint_filter      (maint_filter),
      .maint_part        (maint_part),
      .walk_done         (walk_done),
      .t_valid           (lookup_t_valid),
      .t_op              (t_op),
      .fix_write         (fix_write),
      .fix_write_set     (fix_write_set),
      .fix_write_way     (fix_write_way),
      .fix_write_tag     (fix_write_tag),
      .state_write       (state_write),
      .state_write_set   (state_write_set),
      .state_write_row   (state_write_row),
      .c_valid           (c_valid),
      .c_kind            (c_kind),
      .c_replay          (c_replay),
      .c_rq_idx          (c_rq_idx),
      .c_line            (c_line),
      .m_set             (m_set),
      .m_valid           (m_valid),
      .m_state_we        (m_res.state_we),
      .m_row             (m_row),
      .e_valid           (e_valid),
      .e_state_we        (e_state_we),
      .e_row             (e_row),
      .mshr_lookup_hit   (mshr_lookup_hit),
      .mshr_lookup_idx   (mshr_lookup_idx),
      .wb_match_hit      (wb_match_hit),
      .wb_match_entry    (wb_match_entry),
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

  // Forward the row of the op one ahead
  logic d_forward;
  way_state_t [NUM_WAYS-1:0] d_row;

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
      .d_wb_hit               (d_wb_hit && wb_findable[d_wb_entry]),
      .d_wb_entry             (d_wb_entry),
      .d_rq_hit               (d_rq_hit),
      .d_maint_scope          (d_maint_scope),
      .maint_op               (maint_op),
      .maint_filter           (maint_filter),
      .maint_part             (maint_part),
      .fix_queued             (fix_queued),
      .fix_check              (fix_check),
      .d_before_fix           (d_before_fix),
      .fix_same_set           (fix_same_set),
      .fix_last_way           (fix_last_way),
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
      .wb_alloc_entry         (wb_alloc_entry),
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

  // Sort again in D and correct the early sort
  logic [NUM_WAYS-1:0] repl_pending;
  cost_t [NUM_WAYS-1:0] repl_cost;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      repl_pending[w] = d_row[w].pending;
      repl_cost[w] = d_row[w].cost;
    end
  end

  bw_repl #(
      .NUM_WAYS   (NUM_WAYS),
      .SLICE_INDEX(0)
  ) u_repl (
      .clk             (clk),
      .rst_n           (repl_rst_n),
      .valid           (valid_ways),
      .pending         (repl_pending),
      .mask            (d_mask),
      .on              (d_on),
      .cost            (repl_cost),
      .early_ok        (!d_forward && !d_mask_changed),
      .early_eligible  (d_early_eligible),
      .early_invalid   (d_early_invalid),
      .early_candidates(d_early_candidates),
      .early_minimum   (d_early_minimum),
      .early_decrement (d_early_decrement),
      .advance         (repl_advance),
      .found           (repl_found),
      .victim          (repl_victim),
      .victim_valid    (repl_victim_valid),
      .cost_after      (repl_cost_after),
      .lfsr            (repl_lfsr)
  );

endmodule
