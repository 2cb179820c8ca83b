// Maintenance engine checks

module bw_maint_chk
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned CREDITS = 8,
    parameter int unsigned COUNT_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic busy,
    input logic done,
    input logic active,
    input logic drain_start,
    input logic [MAX_WAYS-1:0] drain_ways,
    input logic drain_done,
    input logic drain,
    input maint_cfg_t cfg,
    input logic [NUM_SLICES-1:0] valid,
    input logic [NUM_SLICES-1:0] ready,
    input maint_req_t [NUM_SLICES-1:0] req,
    input logic [NUM_SLICES-1:0] report,
    input logic line_mode,
    input logic run,
    input logic run_walk,
    input logic [NUM_SLICES-1:0][COUNT_W-1:0] tokens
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

  // Hold each op until the slice takes it
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    a_valid_held :
    assert property (@(posedge clk) disable iff (checks_off) valid[s] && !ready[s] |=> valid[s]);

    a_req_stable :
    assert property (@(posedge clk) disable iff (checks_off) valid[s] && !ready[s] |=> $stable(req[s]));

    a_credit_limit :
    assert property (@(posedge clk) disable iff (checks_off) run_walk |-> 32'(tokens[s]) <= CREDITS);

    a_walk_op_is_a_set :
    assert property (@(posedge clk) disable iff (checks_off) valid[s] && !line_mode |-> req[s].set_walk);
  end

  // Offer line ops one at a time, each to its home slice
  a_one_line_op :
  assert property (@(posedge clk) disable iff (checks_off) active && line_mode |-> $onehot0(valid));

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_home
    a_line_home :
    assert property (@(posedge clk) disable iff (checks_off)
        valid[s] && line_mode |-> !req[s].set_walk && home_slice(req[s].line, NUM_SLICES) == SLICE_W'(s));

    a_line_in_range :
    assert property (@(posedge clk) disable iff (checks_off)
        valid[s] && line_mode |-> req[s].line >= cfg.first && req[s].line <= cfg.last);
  end

  // Done only with nothing outstanding
  a_done_idle :
  assert property (@(posedge clk) disable iff (checks_off)
      done || drain_done |-> valid == '0 && tokens == '0);

  a_done_busy :
  assert property (@(posedge clk) disable iff (checks_off) done |-> busy);

  a_done_ends :
  assert property (@(posedge clk) disable iff (checks_off) done |=> !busy);

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (checks_off) start && !busy |=> busy);

  // Keep the settings and the slots quiet outside an operation or a drain
  a_cfg_stable :
  assert property (@(posedge clk) disable iff (checks_off) active && $past(active) |-> $stable(cfg));

  a_valid_active :
  assert property (@(posedge clk) disable iff (checks_off) valid != '0 |-> active);

  a_report_active :
  assert property (@(posedge clk) disable iff (checks_off) report != '0 |-> active);

  a_reset_idle :
  assert property (@(posedge clk) disable iff (!reset_seen)
      !$past(rst_n) && rst_n |-> !active && valid == '0);

  // Never let a drain and a software operation overlap
  a_drain_start_idle :
  assert property (@(posedge clk) disable iff (checks_off) drain_start |-> !active && !start);

  a_start_outside_drain :
  assert property (@(posedge clk) disable iff (checks_off) start |-> !(active && drain));

  a_drain_silent :
  assert property (@(posedge clk) disable iff (checks_off) drain |-> !busy && !done);

  a_drain_after_start :
  assert property (@(posedge clk) disable iff (checks_off) drain_start |=> active && drain);

  a_drain_done_ends :
  assert property (@(posedge clk) disable iff (checks_off)
      drain_done |-> active && drain ##1 !active);

  // Walk the leaving ways with clean-invalidate while the controller holds them. The line mode
  // flag is set in the setup cycle and read only while the engine runs, so it is checked there.
  a_drain_settings :
  assert property (@(posedge clk) disable iff (checks_off)
      active && drain |-> cfg.op == MAINT_CLEAN_INV && cfg.filter == FILTER_WAYS &&
      cfg.ways == drain_ways);

  a_drain_walks_sets :
  assert property (@(posedge clk) disable iff (checks_off) run && drain |-> !line_mode);

  // End a drain on its last report, and later on a write-back
  c_drain_done_after_last_report :
  cover property (@(posedge clk) disable iff (checks_off) drain_done && $past(report != '0));

  c_drain_done_after_quiet_reports :
  cover property (@(posedge clk) disable iff (checks_off)
      drain_done && $past(report == '0) && $past(report == '0, 2) && $past(report == '0, 3));

endmodule

bind bw_maint bw_maint_chk #(
    .NUM_SLICES(NUM_SLICES),
    .CREDITS   (CREDITS),
    .COUNT_W   (COUNT_W)
) u_bw_maint_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .busy       (busy),
    .done       (done),
    .active     (state_q != IDLE),
    .drain_start(drain_start),
    .drain_ways (drain_ways),
    .drain_done (drain_done),
    .drain      (drain_q),
    .cfg        (cfg_q),
    .valid      (valid_q),
    .ready      (ready),
    .req        (req_q),
    .report     (report),
    .line_mode  (line_mode_q),
    .run        (run),
    .run_walk   (run_walk),
    .tokens     (tokens_q)
);
