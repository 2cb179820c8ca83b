// Fill buffer checker

module bw_fill_buf_chk #(
    parameter int unsigned NUM_MSHRS = 48
) (
    input logic clk,
    input logic rst_n,
    input logic alloc,
    input logic [bw_pkg::MSHR_W-1:0] alloc_idx,
    input logic merge,
    input logic [bw_pkg::MSHR_W-1:0] merge_idx,
    input bw_pkg::byte_mask_t merge_mask,
    input logic merge_complete,
    input logic line_wr,
    input logic [bw_pkg::MSHR_W-1:0] line_idx,
    input logic mem_valid,
    input logic [bw_pkg::MSHR_W-1:0] mem_idx,
    input logic mem_last,
    input logic fill_valid,
    input logic fill_ready,
    input bw_pkg::fill_t fill,
    input logic [bw_pkg::MSHR_W:0] count,
    input logic [1:0] store_count,
    input logic pop
);

  import bw_pkg::*;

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

  logic [MAX_MSHRS-1:0] pending_q;
  logic [MAX_MSHRS-1:0] raised;
  logic [MAX_MSHRS-1:0] taken;

  // Track the MSHRs with an event not yet taken
  always_comb begin
    raised = '0;
    if (mem_valid && mem_last) begin
      raised[mem_idx] = 1'b1;
    end
    if (line_wr) begin
      raised[line_idx] = 1'b1;
    end
    if (merge && merge_complete) begin
      raised[merge_idx] = 1'b1;
    end
    taken = '0;
    if (fill_valid && fill_ready) begin
      taken[fill.mshr] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q | raised) & ~taken;
    end
  end

  // Fill-ready handshake
  a_fill_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(fill_valid));

  a_fill_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      fill_valid && !fill_ready |=> fill_valid && $stable(
      fill
  ));

  // One event per MSHR at a time, so the queue never overflows
  a_one_event :
  assert property (@(posedge clk) disable iff (checks_off) (raised & pending_q) == '0);

  a_queue_room :
  assert property (@(posedge clk) disable iff (checks_off)
      32'(count) + 32'(store_count) - 32'(pop) <= NUM_MSHRS);

  // Writers of one cycle
  logic alloc_clash;
  logic index_ok;

  assign alloc_clash = (merge && merge_idx == alloc_idx) || (mem_valid && mem_idx == alloc_idx) ||
      (line_wr && line_idx == alloc_idx);
  assign index_ok = (!alloc || 32'(alloc_idx) < NUM_MSHRS) &&
      (!merge || 32'(merge_idx) < NUM_MSHRS) && (!line_wr || 32'(line_idx) < NUM_MSHRS) &&
      (!mem_valid || 32'(mem_idx) < NUM_MSHRS);

  a_alloc_alone :
  assert property (@(posedge clk) disable iff (checks_off) alloc |-> !alloc_clash);

  a_mem_or_line :
  assert property (@(posedge clk) disable iff (checks_off)
      mem_valid && line_wr |-> mem_idx != line_idx);

  a_complete_whole :
  assert property (@(posedge clk) disable iff (checks_off)
      merge && merge_complete |-> merge_mask == '1);

  a_index_range :
  assert property (@(posedge clk) disable iff (checks_off) index_ok);

endmodule

bind bw_fill_buf bw_fill_buf_chk #(
    .NUM_MSHRS(NUM_MSHRS)
) u_bw_fill_buf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc         (pipe.alloc),
    .alloc_idx     (pipe.alloc_idx),
    .merge         (pipe.merge),
    .merge_idx     (pipe.merge_idx),
    .merge_mask    (pipe.merge_mask),
    .merge_complete(pipe.merge_complete),
    .line_wr       (pipe.line_wr),
    .line_idx      (pipe.line_idx),
    .mem_valid     (mem.valid),
    .mem_idx       (mem.idx),
    .mem_last      (mem.last),
    .fill_valid    (fill.valid),
    .fill_ready    (fill.ready),
    .fill          (fill.fill),
    .count         ((bw_pkg::MSHR_W + 1)'(count_q)),
    .store_count   (store_count),
    .pop           (pop)
);
