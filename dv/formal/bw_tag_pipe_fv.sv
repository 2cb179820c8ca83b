// Tag pipeline proof harness

module bw_tag_pipe_fv
  import bw_pkg::*;
  import bw_tag_pipe_pkg::*;
#(
    parameter int unsigned NUM_WAYS  = 2,
    parameter int unsigned NUM_SETS  = 2,
    parameter int unsigned NUM_MSHRS = 2,
    parameter int unsigned LINE_BITS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [MAX_PARTS-1:0][MAX_WAYS-1:0] next_way_mask,
    input logic cost_init_done,
    input logic [NUM_PORTS-1:0] in_valid,
    input req_t [NUM_PORTS-1:0] in_fields,
    input logic [NUM_PORTS-1:0][LINE_BITS-1:0] in_line,
    input maint_cfg_t maint_cfg,
    input logic maint_valid,
    input maint_req_t maint_fields,
    input logic [LINE_BITS-1:0] maint_line,
    input logic fill_valid,
    input fill_t fill_fields,
    input logic [$clog2(NUM_MSHRS)-1:0] fill_entry,
    input logic [WORDS-1:0][WORD_CODE_W-1:0] data_rcode,
    input line_data_t fb_rd_data,
    input byte_mask_t fb_rd_merged,
    input word_mask_t fb_rd_poison,
    input logic [WB_W:0] wb_free_count,
    input logic wb_match_hit,
    input logic [WB_W-1:0] wb_match_entry,
    input logic [WB_W-1:0] wb_alloc_entry,
    input logic [WB_ENTRIES-1:0] wb_findable,
    input cost_t fill_cost,
    input logic [NUM_PORTS-1:0] rsp_space
);

  localparam int unsigned WAY_IDX_W = $clog2(NUM_WAYS);

  bw_fill_if fill ();
  bw_data_if data ();
  bw_fb_if fb ();
  bw_wb_if wb ();
  bw_fetch_if fetch ();
  bw_classify_if cls ();

  logic walk_done;
  req_t [NUM_PORTS-1:0] in_req;
  maint_req_t maint_req;
  logic maint_ready;
  logic maint_done;
  logic maint_again;
  line_addr_t maint_done_line;
  fill_t fill_data;
  logic [NUM_PORTS-1:0] in_take;
  logic [NUM_WAYS-1:0] repl_valid;
  logic [NUM_WAYS-1:0] repl_pending;
  logic [NUM_WAYS-1:0] repl_mask;
  logic [NUM_WAYS-1:0] repl_on;
  cost_t [NUM_WAYS-1:0] repl_cost;
  logic repl_advance;
  logic repl_found;
  logic [WAY_W-1:0] repl_victim;
  logic repl_victim_valid;
  cost_t [NUM_WAYS-1:0] repl_cost_after;
  logic [LFSR_W-1:0] repl_lfsr;
  logic [NUM_PORTS-1:0] rsp_push;
  rsp_t [NUM_PORTS-1:0] rsp_data;
  logic commit_valid;
  commit_t commit;
  slice_evt_t evt;
  tag_err_t tag_err;
  data_err_t data_err;
  logic repl_early_ok;
  logic [NUM_WAYS-1:0] repl_early_eligible;
  logic [NUM_WAYS-1:0] repl_early_invalid;
  logic [NUM_WAYS-1:0] repl_early_candidates;
  cost_t repl_early_minimum;
  logic repl_early_decrement;

  // Use a few lines only
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      in_req[p] = in_fields[p];
      in_req[p].line = LINE_ADDR_W'(in_line[p]);
    end
    maint_req = maint_fields;
    maint_req.line = LINE_ADDR_W'(maint_line);
    fill_data = fill_fields;
    fill_data.mshr = MSHR_W'(fill_entry);
  end

  // Drive the data path side
  assign fill.valid = fill_valid;
  assign fill.fill = fill_data;
  assign data.rcode = data_rcode;
  assign fb.rd_data = fb_rd_data;
  assign fb.rd_merged = fb_rd_merged;
  assign fb.rd_poison = fb_rd_poison;
  assign wb.free_count = wb_free_count;
  assign wb.match_hit = wb_match_hit;
  assign wb.match_entry = wb_match_entry;
  assign wb.alloc_entry = wb_alloc_entry;
  assign wb.findable = wb_findable;
  assign cls.cost = fill_cost;

  bw_tag_pipe #(
      .NUM_WAYS (NUM_WAYS),
      .NUM_SETS (NUM_SETS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .next_way_mask  (next_way_mask),
      .way_power      ('{lookup: '1, eligible: '1, shutdown: '0}),
      .cost_init_done (cost_init_done),
      .walk_done      (walk_done),
      .in_valid       (in_valid),
      .in_req         (in_req),
      .in_take        (in_take),
      .maint_cfg      (maint_cfg),
      .maint_valid    (maint_valid),
      .maint_req      (maint_req),
      .maint_ready    (maint_ready),
      .maint_done     (maint_done),
      .maint_again    (maint_again),
      .maint_done_line(maint_done_line),
      .fill           (fill),
      .data           (data),
      .fb             (fb),
      .wb             (wb),
      .fetch          (fetch),
      .cls            (cls),
      .repl_valid     (repl_valid),
      .repl_pending   (repl_pending),
      .repl_mask      (repl_mask),
      .repl_on        (repl_on),
      .repl_cost      (repl_cost),
      .repl_early_ok  (repl_early_ok),
      .repl_early_eligible(repl_early_eligible),
      .repl_early_invalid(repl_early_invalid),
      .repl_early_candidates(repl_early_candidates),
      .repl_early_minimum(repl_early_minimum),
      .repl_early_decrement(repl_early_decrement),
      .repl_advance   (repl_advance),
      .repl_found     (repl_found),
      .repl_victim    (repl_victim),
      .repl_cost_after(repl_cost_after),
      .rsp_push       (rsp_push),
      .rsp_data       (rsp_data),
      .rsp_space      (rsp_space),
      .commit_valid   (commit_valid),
      .commit         (commit),
      .evt            (evt),
      .tag_err        (tag_err),
      .data_err       (data_err)
  );

  bw_repl #(
      .NUM_WAYS(NUM_WAYS)
  ) u_repl (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (repl_valid),
      .pending     (repl_pending),
      .mask        (repl_mask),
      .on          ('1),
      .cost        (repl_cost),
      .early_ok    (repl_early_ok),
      .early_eligible(repl_early_eligible),
      .early_invalid(repl_early_invalid),
      .early_candidates(repl_early_candidates),
      .early_minimum(repl_early_minimum),
      .early_decrement(repl_early_decrement),
      .advance     (repl_advance),
      .found       (repl_found),
      .victim      (repl_victim),
      .victim_valid(repl_victim_valid),
      .cost_after  (repl_cost_after),
      .lfsr        (repl_lfsr)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Shadow the MSHR file from the commit record
  logic [NUM_MSHRS-1:0] live_q;
  line_addr_t [NUM_MSHRS-1:0] line_q;
  logic [NUM_MSHRS-1:0] fill_sent_q;
  logic allocates;
  logic releases;
  logic [WAY_IDX_W-1:0] victim;
  logic [$clog2(NUM_MSHRS)-1:0] alloc_entry;
  logic [$clog2(NUM_MSHRS)-1:0] commit_entry;

  assign allocates = commit_valid && (commit.outcome == OUT_MISS || commit.outcome == OUT_SELF_FILL);
  assign releases = commit_valid && commit.kind == OP_FILL;
  assign victim = repl_victim[WAY_IDX_W-1:0];
  assign alloc_entry = fb.alloc_idx[$clog2(NUM_MSHRS)-1:0];
  assign commit_entry = commit.mshr[$clog2(NUM_MSHRS)-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
      fill_sent_q <= '0;
    end else begin
      if (releases) begin
        live_q[commit_entry] <= 1'b0;
        fill_sent_q[commit_entry] <= 1'b0;
      end
      if (allocates) begin
        live_q[commit_entry] <= 1'b1;
        line_q[commit_entry] <= commit.line;
      end
      if (fill_valid && fill.ready) begin
        fill_sent_q[fill_entry] <= 1'b1;
      end
    end
  end

  // Count maintenance ops between their take and their report
  logic [3:0] maint_open_q;
  maint_cfg_t maint_cfg_q;

  always_ff @(posedge clk) begin
    maint_cfg_q <= maint_cfg;
    if (!rst_n) begin
      maint_open_q <= '0;
    end else begin
      maint_open_q <= maint_open_q + 4'(maint_ready) - 4'(maint_done);
    end
  end

  // Environment
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (fill_valid) begin
      assume (live_q[fill_entry] && !fill_sent_q[fill_entry]);
    end
    if (started_q && rst_n && maint_cfg != maint_cfg_q) begin
      assume (maint_open_q == '0 && !maint_valid);
    end
  end

  // Note freed MSHRs and commits to a line with a live MSHR
  logic [NUM_MSHRS-1:0] freed_q;
  logic line_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed_q <= '0;
    end else if (releases) begin
      freed_q[commit_entry] <= 1'b1;
    end
  end

  always_comb begin
    line_live = 1'b0;
    for (int unsigned i = 0; i < NUM_MSHRS; i++) begin
      line_live |= live_q[i] && line_q[i] == commit.line;
    end
  end

  // Reach of the bound
  always_comb begin
    if (started_q && rst_n) begin
      c_miss : cover (allocates);
      c_merge : cover (commit_valid && commit.outcome == OUT_MERGE);
      c_fill : cover (releases);
      c_reuse : cover (allocates && freed_q[commit_entry]);
      c_replay_live : cover (commit_valid && commit.outcome == OUT_REPLAY && line_live);
      c_maint : cover (maint_done);
    end
  end

  // Note stage C as the write-back buffer sees it
  logic reset_done_q;
  logic advance_q;
  logic match_valid_q;
  line_addr_t match_line_q;

  always_ff @(posedge clk) begin
    reset_done_q <= rst_n;
    advance_q <= wb.advance;
    match_valid_q <= wb.match_valid;
    match_line_q <= wb.match_line;
  end

  // Properties
  always_comb begin
    if (started_q && !advance_q) begin
      a_match_line_held : assert (wb.match_line == match_line_q);
    end
    if (started_q && !reset_done_q) begin
      a_match_empty_after_reset : assert (!wb.match_valid);
    end else if (started_q && !advance_q) begin
      a_match_valid_held : assert (wb.match_valid == match_valid_q);
    end
    if (started_q && rst_n) begin
      for (int unsigned i = 0; i < NUM_MSHRS; i++) begin
        for (int unsigned j = i + 1; j < NUM_MSHRS; j++) begin
          a_mshr_unique : assert (!(live_q[i] && live_q[j] && line_q[i] == line_q[j]));
        end
      end
      a_alloc_matches : assert (fb.alloc == allocates);
      if (fb.alloc) begin
        a_alloc_free : assert (32'(fb.alloc_idx) < NUM_MSHRS && !live_q[alloc_entry] &&
                               commit.mshr == fb.alloc_idx);
      end
      if (releases) begin
        a_release_live : assert (32'(commit.mshr) < NUM_MSHRS && live_q[commit_entry]);
      end
      if (repl_advance) begin
        a_victim_legal : assert (repl_found && 32'(repl_victim) < NUM_WAYS && repl_mask[victim] &&
                                 !repl_pending[victim]);
      end
    end
  end

endmodule
