// Tag pipeline stages T and C

module bw_tag_pipe_lookup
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

    // Op in T
    input logic t_valid,
    input op_t  t_op,

    // Tag correction and state writes
    input logic                      fix_write,
    input logic       [   SET_W-1:0] fix_write_set,
    input logic       [   WAY_W-1:0] fix_write_way,
    input logic       [   TAG_W-1:0] fix_write_tag,
    input logic                      state_write,
    input logic       [   SET_W-1:0] state_write_set,
    input way_state_t [NUM_WAYS-1:0] state_write_row,

    // Op in C
    output logic                  c_valid,
    output op_kind_e              c_kind,
    output logic                  c_replay,
    output logic       [RQ_W-1:0] c_rq_idx,
    output line_addr_t            c_line,

    // Ops in M and E
    input logic       [   SET_W-1:0] m_set,
    input logic                      m_valid,
    input logic                      m_state_we,
    input way_state_t [NUM_WAYS-1:0] m_row,
    input logic                      e_valid,
    input logic                      e_state_we,
    input way_state_t [NUM_WAYS-1:0] e_row,

    // Lookups of the line in C
    input logic              mshr_lookup_hit,
    input logic [MSHR_W-1:0] mshr_lookup_idx,
    input logic              wb_match_hit,
    input logic [  WB_W-1:0] wb_match_entry,
    input logic              rq_match_hit,
    input logic              rq_match_kept,

    // Stage D registers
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
    output logic       [NUM_WAYS-1:0]                   d_early_eligible,
    output logic       [NUM_WAYS-1:0]                   d_early_invalid,
    output logic       [NUM_WAYS-1:0]                   d_early_candidates,
    output cost_t                                       d_early_minimum,
    output logic                                        d_early_decrement,
    output logic                                        d_mshr_hit,
    output logic       [  MSHR_W-1:0]                   d_mshr_idx,
    output logic                                        d_wb_hit,
    output logic       [    WB_W-1:0]                   d_wb_entry,
    output logic                                        d_rq_hit,
    output logic                                        d_same_line_ahead,
    output logic                                        d_same_set_ahead,
    output logic                                        d_before_fix,
    output logic                                        d_fence_ahead,
    output logic       [NUM_WAYS-1:0]                   d_maint_scope
);

  op_t c_op;
  logic c_same_set_m;
  logic c_same_set_e;
  logic [NUM_WAYS-1:0] tag_raw_match;
  logic [NUM_WAYS-1:0] tag_syndrome_nonzero;
  logic [NUM_WAYS-1:0] tag_uncorrectable;
  logic [NUM_WAYS-1:0][TAG_W-1:0] tag_stored;
  logic [NUM_WAYS-1:0][TAG_W-1:0] tag_corrected;
  logic [NUM_WAYS-1:0][WORD_CHECK_W-1:0] tag_syndrome;
  way_state_t [NUM_WAYS-1:0] state_read_row;

  // Stage T, tag and state reads, fill tag write

  logic [SET_W-1:0] t_set;
  logic tag_read;
  logic tag_write;

  assign t_set = t_op.line[SET_W-1:0];
  assign tag_read = t_valid && advance && t_op.kind != OP_FILL;
  assign tag_write = (t_valid && advance && t_op.kind == OP_FILL) || fix_write;

  bw_tag_pipe_tags #(
      .NUM_WAYS(NUM_WAYS),
      .NUM_SETS(NUM_SETS)
  ) u_tags (
      .clk             (clk),
      .lookup          (way_power.lookup[NUM_WAYS-1:0]),
      .shutdown        (way_power.shutdown[NUM_WAYS-1:0]),
      .read            (tag_read),
      .write           (tag_write),
      .set             (fix_write ? fix_write_set : t_set),
      .write_way       (fix_write ? fix_write_way : t_op.fill.info.way),
      .write_tag       (fix_write ? fix_write_tag : t_op.line[LINE_ADDR_W-1:SET_W]),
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

  // Compare sets with the ops that will be in M and E while this op is in C. Keep the ways whose
  // tags the op read.
  logic [NUM_WAYS-1:0] c_lookup;

  always_ff @(posedge clk) begin
    if (advance) begin
      c_op <= t_op;
      c_lookup <= way_power.lookup[NUM_WAYS-1:0];
      c_same_set_m <= d_op.line[SET_W-1:0] == t_set;
      c_same_set_e <= m_set == t_set;
    end
  end

  // Stage C, compare and match

  logic [SET_W-1:0] c_set;
  way_state_t [NUM_WAYS-1:0] c_row;
  logic [NUM_WAYS-1:0] c_mask;
  logic [NUM_WAYS-1:0] c_on;
  logic [NUM_WAYS-1:0] c_valid_ways;
  logic [NUM_WAYS-1:0] c_pending_ways;
  cost_t [NUM_WAYS-1:0] c_cost;
  logic [NUM_WAYS-1:0] c_eligible;
  logic [NUM_WAYS-1:0] c_eligible_invalid;
  logic [NUM_WAYS-1:0] c_candidates;
  cost_t c_minimum;
  logic c_decrement;
  logic [NUM_WAYS-1:0] d_next_mask;
  logic [NUM_WAYS-1:0] d_next_on;


  assign c_kind = c_op.kind;
  assign c_replay = c_op.replay;
  assign c_rq_idx = c_op.rq_idx;
  assign c_line = c_op.line;
  assign c_set = c_line[SET_W-1:0];

  // Register the maintenance settings, so that C and D start from local flops. The settings hold
  // still while ops flow, and an op reaches C two cycles after A, so the copy is current there.
  maint_cfg_t maint_cfg_q;

  always_ff @(posedge clk) begin
    maint_cfg_q <= maint_cfg;
  end

  assign maint_op = maint_cfg_q.op;
  assign maint_filter = maint_cfg_q.filter;
  assign maint_part = maint_cfg_q.part;

  // Compare the stored line of each way with the range of a set walk, keep the ways that a way
  // filter names, and drop the ways below the start way. D only reads the result, because these
  // compares would not fit in D.
  line_addr_t [NUM_WAYS-1:0] c_way_line;
  logic [NUM_WAYS-1:0] c_maint_scope;
  logic [WAY_W-1:0] c_start_way;

  assign c_start_way = c_line[SET_W+:WAY_W];

  always_comb begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      c_way_line[w] = {tag_stored[w], c_line[SET_W-1:0]};
      c_maint_scope[w] = WAY_W'(w) >= c_start_way && (maint_cfg_q.filter != FILTER_RANGE ||
          (c_way_line[w] >= maint_cfg_q.first && c_way_line[w] <= maint_cfg_q.last)) &&
          (maint_cfg_q.filter != FILTER_WAYS || maint_cfg_q.ways[w]);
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
    if (m_valid && m_state_we && c_same_set_m) begin
      c_row = m_row;
    end
  end

  // Sort the ways for victim choice ahead of stage D, with the mask and the ways on that D will
  // see. Stage D takes this sort unless the op ahead changes the row or the mask or the ways on
  // change while the op waits in D. A way whose tags were not read counts as invalid.
  assign c_mask = next_way_mask[c_op.req.part][NUM_WAYS-1:0];
  assign c_on   = way_power.eligible[NUM_WAYS-1:0];

  always_comb begin
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      c_valid_ways[w] = c_row[w].valid && c_lookup[w];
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
      .on              (c_on),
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
      d_lookup <= c_lookup;
      d_raw_match <= tag_raw_match & c_lookup;
      d_syndrome_nonzero <= tag_syndrome_nonzero & c_lookup;
      d_uncorrectable <= tag_uncorrectable & c_lookup;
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
      d_wb_hit <= wb_match_hit && !c_op.set_walk;
      d_wb_entry <= wb_match_entry;
      d_same_line_ahead <= d_valid && d_op.line == c_line && !d_op.set_walk && !c_op.set_walk;
      d_same_set_ahead <= d_valid && d_op.line[SET_W-1:0] == c_set;
      d_fence_ahead <= d_valid && d_op.set_walk && !c_op.set_walk && d_op.line[SET_W-1:0] == c_set;
      d_maint_scope <= c_maint_scope;
    end
  end

  // Drop a replay-queue match whose entry left in the op's C cycle once the op waits in D, because
  // line order counts a commit only up to the cycle before the decision
  logic d_rq_kept;

  always_ff @(posedge clk) begin
    if (advance) begin
      d_rq_hit  <= rq_match_hit && !c_op.set_walk;
      d_rq_kept <= rq_match_kept && !c_op.set_walk;
    end else begin
      d_rq_hit <= d_rq_kept;
    end
  end

  // Follow the mask and the ways on of the op in D while it waits, and note a change
  assign d_next_mask = next_way_mask[d_op.req.part][NUM_WAYS-1:0];
  assign d_next_on   = way_power.eligible[NUM_WAYS-1:0];

  always_ff @(posedge clk) begin
    if (advance) begin
      d_mask <= c_mask;
      d_on   <= c_on;
    end else begin
      d_mask <= d_next_mask;
      d_on   <= d_next_on;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_mask_changed <= 1'b0;
    end else if (advance) begin
      d_mask_changed <= 1'b0;
    end else if (d_next_mask != d_mask || d_next_on != d_on) begin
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

endmodule
