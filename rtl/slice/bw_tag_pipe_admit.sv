// Tag pipeline stage A

module bw_tag_pipe_admit
  import bw_pkg::*;
  import bw_tag_pipe_pkg::*;
#(
    parameter int unsigned NUM_SETS = 2048,
    localparam int unsigned SET_W = $clog2(NUM_SETS)
) (
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic advance,
    input logic walk_done,
    input logic cost_init_done,
    input logic fix_pending,

    input  logic [NUM_PORTS-1:0] in_valid,
    input  req_t [NUM_PORTS-1:0] in_req,
    output logic [NUM_PORTS-1:0] in_take,

    input  logic       maint_valid,
    input  maint_req_t maint_req,
    output logic       maint_ready,

    input  logic       fill_valid,
    input  fill_t      fill_data,
    input  mshr_info_t fill_info,
    output logic       fill_ready,
    output logic       fill_pick,

    input  logic            rq_out_valid,
    input  op_t             rq_out_op,
    output logic            rq_take,
    input  logic [  RQ_W:0] rq_free,
    input  logic [  RQ_W:0] rq_maint,
    input  logic [MSHR_W:0] mshr_free,
    input  logic [  WB_W:0] wb_free_count,

    input logic     c_valid,
    input op_kind_e c_kind,
    input logic     c_replay,
    input logic     d_valid,
    input op_kind_e d_kind,
    input logic     d_replay,

    output logic t_valid,
    output op_t  t_op
);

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
  assign c_reserves = c_valid && c_kind != OP_FILL;
  assign d_reserves = d_valid && d_kind != OP_FILL;
  assign reserved_all = 2'(t_reserves) + 2'(c_reserves) + 2'(d_reserves);
  assign reserved_new = 2'(t_reserves && !t_op.replay) + 2'(c_reserves && !c_replay) +
      2'(d_reserves && !d_replay);
  assign admit_replay = mshr_free > (MSHR_W + 1)'(reserved_all) &&
      wb_free_count > (WB_W + 1)'(reserved_all);
  assign admit_new = admit_replay && rq_free > (RQ_W + 1)'(reserved_new);

  // Let maintenance ops hold at most four replay-queue slots, so that port requests always have the
  // other four
  localparam int unsigned MAINT_SLOTS = RQ_DEPTH - 4;
  logic [1:0] reserved_maint;
  logic maint_room;
  logic admit_maint;
  logic admit_port;

  assign reserved_maint = 2'(t_reserves && !t_op.replay && t_op.kind == OP_MAINT) +
      2'(c_reserves && !c_replay && c_kind == OP_MAINT) +
      2'(d_reserves && !d_replay && d_kind == OP_MAINT);
  assign maint_room = rq_maint + (RQ_W + 1)'(reserved_maint) < (RQ_W + 1)'(MAINT_SLOTS);
  assign admit_maint = admit_new && maint_room;

  // Keep the last free slot for a waiting maintenance op. Port requests that wait for ways of a busy
  // set would otherwise take every slot as it frees and hold the walk back for as long as they come.
  assign admit_port = admit_new &&
      rq_free > (RQ_W + 1)'(reserved_new) + (RQ_W + 1)'(maint_valid && maint_room);

  // Pick fills, then replays, then new requests
  assign a_block = hold || !walk_done || !cost_init_done || fix_pending;
  assign pick_fill = !a_block && fill_valid;
  assign pick_replay = !a_block && !fill_valid && rq_out_valid && admit_replay;
  assign pick_new = !a_block && !fill_valid && !rq_out_valid &&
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
  assign port_idx   = source_idx[PORT_W-1:0];

  logic unused_source;
  assign unused_source = ^source_idx;

  // Leave the fill's depth and weight to the weighting beside the stages
  logic unused_weighting;
  assign unused_weighting = ^{fill_data.depth, fill_data.weight};

  assign fill_ready = !a_block;
  assign fill_pick = pick_fill;
  assign rq_take = pick_replay;
  assign in_take = pick_new ? port_grant : '0;
  assign maint_ready = pick_new && source_grant[NUM_PORTS];

  // Build the op
  always_comb begin
    a_op = '0;
    if (pick_fill) begin
      a_op.kind = OP_FILL;
      a_op.fill.mshr = fill_data.mshr;
      a_op.fill.src = fill_data.src;
      a_op.fill.now = fill_data.now;
      a_op.fill.err = fill_data.err;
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

endmodule
