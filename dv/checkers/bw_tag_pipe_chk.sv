// Tag pipeline checks

module bw_tag_pipe_chk
  import bw_pkg::*;
  import bw_tag_pipe_pkg::*;
#(
    parameter int unsigned NUM_WAYS  = 16,
    parameter int unsigned WAY_IDX_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic [16:0] effects,
    input logic fill_valid,
    input logic fill_ready,
    input fill_t fill_data,
    input logic [NUM_PORTS-1:0] in_valid,
    input logic [NUM_PORTS-1:0] in_take,
    input logic [NUM_PORTS-1:0] rsp_push,
    input logic [NUM_PORTS-1:0] rsp_space,
    input logic d_valid,
    input op_kind_e d_kind,
    input logic [WAY_W-1:0] d_fill_way,
    input logic [NUM_WAYS-1:0] hit_ways,
    input way_state_t [NUM_WAYS-1:0] d_row,
    input logic entry_valid,
    input logic repl_advance,
    input logic repl_found,
    input logic [WAY_W-1:0] repl_victim,
    input logic [NUM_WAYS-1:0] repl_mask,
    input logic [NUM_WAYS-1:0] repl_on,
    input logic [NUM_WAYS-1:0] repl_pending,
    input logic mshr_alloc,
    input logic [MSHR_W:0] mshr_free,
    input logic wb_alloc,
    input logic [WB_W:0] wb_free,
    input logic maint_valid,
    input logic maint_ready,
    input logic [RQ_W:0] rq_free,
    input logic [1:0] reserved_new,
    input logic [RQ_W:0] rq_maint,
    input logic [1:0] reserved_maint,
    input logic maint_done,
    input logic d_set_walk,
    input outcome_e d_outcome,
    input logic d_evict_dirty,
    input logic [WAY_W-1:0] d_way,
    input way_state_t [NUM_WAYS-1:0] d_new_row,
    input logic fetch_valid,
    input logic cls_valid,
    input logic [NUM_WAYS-1:0] d_uncorrectable,
    input logic mshr_live,
    input logic commit_valid,
    input outcome_e commit_outcome,
    input logic tag_report,
    input logic tag_drop,
    input logic [WAY_W-1:0] error_way,
    input logic m_state_we,
    input way_state_t [NUM_WAYS-1:0] m_row,
    input logic occ_drop,
    input logic tag_err_corrected,
    input logic tag_err_uncorrectable,
    input logic fix_push,
    input logic fix_placed,
    input logic [NUM_WAYS-1:0] lookup,
    input logic [NUM_WAYS-1:0] shutdown,
    input logic tag_read,
    input logic tag_write,
    input logic [WAY_W-1:0] tag_write_way,
    input logic data_req,
    input logic [WAY_W-1:0] data_way,
    input count_t d_fill_now,
    input count_t d_fill_snapshot,
    input count_t d_weighted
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

  localparam int unsigned MAINT_KEEP = 4;
  localparam int unsigned MAINT_SLOTS = RQ_DEPTH - MAINT_KEEP;

  logic [WAY_IDX_W-1:0] victim;
  logic [WAY_IDX_W-1:0] fill_way;
  assign victim   = repl_victim[WAY_IDX_W-1:0];
  assign fill_way = d_fill_way[WAY_IDX_W-1:0];

  logic [WAY_IDX_W-1:0] drop_way_q;
  always_ff @(posedge clk) begin
    drop_way_q <= error_way[WAY_IDX_W-1:0];
  end

  logic unused_high;
  assign unused_high = ^{d_fill_way, repl_victim, d_way, error_way};

  // Hold freezes every access and state change
  a_hold_freezes :
  assert property (@(posedge clk) disable iff (checks_off) hold |-> effects == '0);

  // Fill events wait with a stable payload
  a_fill_stable :
  assert property (@(posedge clk) disable iff (checks_off)
      fill_valid && !fill_ready |=> fill_valid && $stable(
      fill_data
  ));

  a_take_valid :
  assert property (@(posedge clk) disable iff (checks_off) (in_take & ~in_valid) == '0);

  a_take_one :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(in_take));

  a_push_space :
  assert property (@(posedge clk) disable iff (checks_off) (rsp_push & ~rsp_space) == '0);

  // At most one copy of a line per set
  a_one_copy :
  assert property (@(posedge clk) disable iff (checks_off) d_valid && d_kind != OP_FILL |-> $onehot0(
      hit_ways
  ));

  // Victims inside the partition mask, on and never pending
  a_victim_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      repl_advance |-> repl_found && repl_mask[victim] && repl_on[victim] && !repl_pending[victim]);

  // Access the RAMs of looked-up ways only, and never a RAM that is shut down
  logic [WAY_IDX_W-1:0] data_index;
  assign data_index = data_way[WAY_IDX_W-1:0];

  a_data_way_looked_up :
  assert property (@(posedge clk) disable iff (checks_off)
      data_req |-> 32'(data_way) < NUM_WAYS && lookup[data_index]);

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_tag_way
    logic way_write;
    assign way_write = tag_write && tag_write_way == WAY_W'(w);

    a_tag_write_looked_up :
    assert property (@(posedge clk) disable iff (checks_off) way_write |-> lookup[w]);

    a_tag_no_access_in_shutdown :
    assert property (@(posedge clk) disable iff (checks_off)
        (tag_read && lookup[w]) || way_write |-> !shutdown[w]);
  end

  a_fill_pending_way :
  assert property (@(posedge clk) disable iff (checks_off)
      d_valid && d_kind == OP_FILL |-> d_row[fill_way].pending && entry_valid);

  // Admission reserved what stage D allocates
  a_mshr_reserved :
  assert property (@(posedge clk) disable iff (checks_off) mshr_alloc |-> mshr_free != '0);

  a_wb_reserved :
  assert property (@(posedge clk) disable iff (checks_off) wb_alloc |-> wb_free != '0);

  // Maintenance ops are taken like a port request
  a_maint_take :
  assert property (@(posedge clk) disable iff (checks_off) maint_ready |-> maint_valid && in_take == '0);

  // Leave four replay slots to port requests
  a_maint_keep :
  assert property (@(posedge clk) disable iff (checks_off)
      maint_ready |-> 32'(rq_maint) + 32'(reserved_maint) < MAINT_SLOTS);

  // Keep the last free slot for a maintenance op that may still take one
  a_port_leaves_slot :
  assert property (@(posedge clk) disable iff (checks_off)
      |in_take && maint_valid && 32'(rq_maint) + 32'(reserved_maint) < MAINT_SLOTS |->
      32'(rq_free) > 32'(reserved_new) + 1);

  // Maintenance ops allocate nothing, fetch nothing, train nothing and never step the LFSR
  logic d_maint;
  assign d_maint = d_valid && d_kind == OP_MAINT;

  a_maint_no_alloc :
  assert property (@(posedge clk) disable iff (checks_off)
      d_maint |-> !repl_advance && !mshr_alloc && !fetch_valid && !cls_valid);

  a_maint_outcome :
  assert property (@(posedge clk) disable iff (checks_off)
      d_maint |-> d_outcome == OUT_MAINT || d_outcome == OUT_REPLAY);

  // A set walk commits only on a set without pending ways
  a_maint_set_not_pending :
  assert property (@(posedge clk) disable iff (checks_off)
      d_maint && d_set_walk && d_outcome == OUT_MAINT |-> repl_pending == '0);

  // A line op commits only when its line has no live MSHR
  a_maint_line_no_mshr :
  assert property (@(posedge clk) disable iff (checks_off)
      d_maint && !d_set_walk && d_outcome == OUT_MAINT |-> !mshr_live);

  a_maint_wb_way :
  assert property (@(posedge clk) disable iff (checks_off)
      d_maint && d_evict_dirty |-> d_row[d_way[WAY_IDX_W-1:0]].valid &&
      d_row[d_way[WAY_IDX_W-1:0]].dirty && !d_row[d_way[WAY_IDX_W-1:0]].pending);

  a_maint_done :
  assert property (@(posedge clk) disable iff (checks_off)
      maint_done |-> $past(d_maint && d_outcome == OUT_MAINT && !hold));

  // A maintenance op only clears valid and dirty bits, and never on a pending way
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_maint_way
    a_maint_row :
    assert property (@(posedge clk) disable iff (checks_off)
        d_maint |-> d_new_row[w].cost == d_row[w].cost && d_new_row[w].part == d_row[w].part &&
        d_new_row[w].pending == d_row[w].pending && (d_row[w].valid || !d_new_row[w].valid) &&
        (d_row[w].dirty || !d_new_row[w].dirty));

    a_maint_pending_kept :
    assert property (@(posedge clk) disable iff (checks_off)
        d_maint && d_row[w].pending |-> d_new_row[w].dirty == d_row[w].dirty &&
        (d_new_row[w].valid == d_row[w].valid || d_uncorrectable[w]));
  end

  // An op that handles a tag error replays, and a dropped way leaves its row and its partition
  a_tag_error_replays :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_valid && tag_report |-> commit_outcome == OUT_REPLAY);

  a_drop_reported :
  assert property (@(posedge clk) disable iff (checks_off) commit_valid && tag_drop |-> tag_report);

  a_drop_clears_way :
  assert property (@(posedge clk) disable iff (checks_off)
      commit_valid && tag_drop |=> m_state_we && !m_row[drop_way_q].valid && !m_row[drop_way_q].dirty);

  a_drop_leaves_partition :
  assert property (@(posedge clk) disable iff (checks_off) commit_valid && tag_drop |=> occ_drop);

  a_drop_only_on_report :
  assert property (@(posedge clk) disable iff (checks_off) occ_drop |-> tag_err_uncorrectable);

  a_tag_report_one_kind :
  assert property (@(posedge clk) disable iff (checks_off) !(tag_err_corrected && tag_err_uncorrectable));

  // Every tag correction finds room in the queue
  a_fix_queued :
  assert property (@(posedge clk) disable iff (checks_off) fix_push |-> fix_placed);

  // Follow the depth and weight of each fill from stage A to D, and check its weighted delta
  depth_t [2:0] depth_q;
  weight_t [2:0] weight_q;
  logic [31:0] delta;
  logic [31:0] discount;

  always_ff @(posedge clk) begin
    if (!hold) begin
      depth_q  <= {depth_q[1:0], fill_data.depth};
      weight_q <= {weight_q[1:0], fill_data.weight};
    end
  end

  assign delta = 32'(count_t'(d_fill_now - d_fill_snapshot));
  assign discount = 32'(depth_q[2]) * 32'(weight_q[2]);

  a_weighted_delta :
  assert property (@(posedge clk) disable iff (checks_off)
      d_valid && d_kind == OP_FILL |->
      32'(d_weighted) == (discount > delta ? 32'd0 : delta - discount));

endmodule

bind bw_tag_pipe bw_tag_pipe_chk #(
    .NUM_WAYS (NUM_WAYS),
    .WAY_IDX_W(WAY_IDX_W)
) u_bw_tag_pipe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .hold(hold),
    .effects({
      data.req,
      state_write,
      u_lookup.tag_read,
      u_lookup.tag_write,
      fb.merge,
      fb.line_wr,
      fb.alloc,
      wb.alloc,
      wb.data_valid,
      fetch.valid,
      commit_valid,
      cls.commit_valid,
      cls.lookup_valid,
      repl_advance,
      |in_take,
      rq_take,
      maint_ready
    }),
    .fill_valid(fill.valid),
    .fill_ready(fill.ready),
    .fill_data(fill.fill),
    .d_fill_now(d_op.fill.now),
    .d_fill_snapshot(d_op.fill.info.snapshot),
    .d_weighted(d_weighted),
    .in_valid(in_valid),
    .in_take(in_take),
    .rsp_push(rsp_push),
    .rsp_space(rsp_space),
    .d_valid(d_valid),
    .d_kind(d_op.kind),
    .d_fill_way(d_op.fill.info.way),
    .hit_ways(hit_ways),
    .d_row(d_row),
    .entry_valid(entry_valid),
    .repl_advance(repl_advance),
    .repl_found(repl_found),
    .repl_victim(repl_victim),
    .repl_mask(repl_mask),
    .repl_on(repl_on),
    .repl_pending(repl_pending),
    .mshr_alloc(mshr_alloc),
    .mshr_free(mshr_free),
    .wb_alloc(wb.alloc),
    .wb_free(wb.free_count),
    .maint_valid(maint_valid),
    .maint_ready(maint_ready),
    .rq_free(rq_free),
    .reserved_new(u_admit.reserved_new),
    .rq_maint(rq_maint),
    .reserved_maint(u_admit.reserved_maint),
    .maint_done(maint_done),
    .d_set_walk(d_op.set_walk),
    .d_outcome(d_res.outcome),
    .d_evict_dirty(d_res.evict_dirty),
    .d_way(d_res.way),
    .d_new_row(d_new_row),
    .fetch_valid(fetch.valid),
    .cls_valid(cls.commit_valid),
    .d_uncorrectable(d_uncorrectable),
    .mshr_live(u_decide.mshr_live),
    .commit_valid(commit_valid),
    .commit_outcome(commit.outcome),
    .tag_report(tag_report),
    .tag_drop(tag_drop),
    .error_way(fix_way),
    .m_state_we(m_res.state_we),
    .m_row(m_row),
    .occ_drop(evt.occ_drop),
    .tag_err_corrected(tag_err.corrected),
    .tag_err_uncorrectable(tag_err.uncorrectable),
    .fix_push(u_fix.fix_push),
    .fix_placed(u_fix.fix_placed),
    .lookup(way_power.lookup[NUM_WAYS-1:0]),
    .shutdown(way_power.shutdown[NUM_WAYS-1:0]),
    .tag_read(u_lookup.tag_read),
    .tag_write(u_lookup.tag_write),
    .tag_write_way(u_lookup.u_tags.write_way),
    .data_req(data.req),
    .data_way(data.way)
);

