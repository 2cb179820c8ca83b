// Tag correction queue

module bw_tag_pipe_fix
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
    input logic advance,
    input logic t_valid,

    // Correction found in stage D
    input logic                               d_go,
    input op_kind_e                           d_kind,
    input logic     [   SET_W-1:0]            d_set,
    input logic                               d_before_fix,
    input logic                               fix_request,
    input logic     [   WAY_W-1:0]            fix_way,
    input logic     [NUM_WAYS-1:0][TAG_W-1:0] corrected_tag,

    // Tag write in an empty T slot
    output logic             fix_pending,
    output logic             fix_write,
    output logic [SET_W-1:0] write_set,
    output logic [WAY_W-1:0] write_way,
    output logic [TAG_W-1:0] write_tag,
    output logic             fix_last,

    // Checks of stage D
    output logic [   SET_W-1:0] fixed_set_q,
    output logic [   WAY_W-1:0] fixed_way_q,
    output logic                fix_check_q,
    output logic [NUM_WAYS-1:0] fix_queued
);

  // Stage A stops while any correction waits, so only the ops then in T, C and D and the one entering
  // T can still request one, and four entries always suffice.
  localparam int unsigned FIX_DEPTH = 4;
  logic [FIX_DEPTH-1:0] fix_valid_q;
  logic [FIX_DEPTH-1:0][SET_W-1:0] fix_set_q;
  logic [FIX_DEPTH-1:0][WAY_W-1:0] fix_way_q;
  logic [FIX_DEPTH-1:0][TAG_W-1:0] fix_tag_q;
  logic fix_push;

  // Select the corrected tag of the way in error
  logic [WAY_IDX_W-1:0] error_way;
  logic [TAG_W-1:0] fix_tag;

  assign error_way = fix_way[WAY_IDX_W-1:0];
  assign fix_tag = 32'(error_way) < NUM_WAYS ? corrected_tag[error_way] : '0;

  // Write the head in the next empty T slot
  assign fix_write = fix_pending && !t_valid && advance;
  assign write_set = fix_set_q[0];
  assign write_way = fix_way_q[0];
  assign write_tag = fix_tag_q[0];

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
    fix_set_next   = fix_set_q;
    fix_way_next   = fix_way_q;
    fix_tag_next   = fix_tag_q;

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
        fix_tag_next[i] = fix_tag;
      end
    end
  end

  // Check the last corrected way at the next op of its set that reads the tags after the write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fix_check_q <= 1'b0;
    end else if (fix_write) begin
      fix_check_q <= 1'b1;
    end else if (d_go && d_kind != OP_FILL &&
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

endmodule
