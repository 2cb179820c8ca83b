// MSHR file checks

module bw_mshr_chk
  import bw_pkg::*;
  import bw_tag_pipe_pkg::*;
#(
    parameter int unsigned NUM_MSHRS = 48,
    parameter int unsigned ENTRY_W   = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_MSHRS-1:0] valid_q,
    input mshr_info_t [NUM_MSHRS-1:0] info_q,
    input logic [NUM_MSHRS-1:0][TARGET_W:0] count_q,
    input logic [NUM_MSHRS-1:0][MAX_TARGETS-1:0] target_valid_q,
    input logic [MSHR_W:0] free_count,
    input logic alloc,
    input logic [ENTRY_W-1:0] new_entry,
    input logic add_target,
    input logic [ENTRY_W-1:0] add_entry,
    input logic set_merged,
    input logic [ENTRY_W-1:0] merged_entry,
    input logic release_valid,
    input logic [ENTRY_W-1:0] release_entry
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

  // Count live entries sharing a line with another
  function automatic logic duplicate_line(logic [NUM_MSHRS-1:0] valid,
                                          mshr_info_t [NUM_MSHRS-1:0] info);
    logic found;
    found = 1'b0;
    for (int i = 0; i < NUM_MSHRS; i++) begin
      for (int j = i + 1; j < NUM_MSHRS; j++) begin
        if (valid[i] && valid[j] && info[i].line == info[j].line) begin
          found = 1'b1;
        end
      end
    end
    return found;
  endfunction

  function automatic logic targets_consistent(logic [NUM_MSHRS-1:0] valid,
                                              logic [NUM_MSHRS-1:0][TARGET_W:0] count,
                                              logic [NUM_MSHRS-1:0][MAX_TARGETS-1:0] targets);
    logic good;
    good = 1'b1;
    for (int i = 0; i < NUM_MSHRS; i++) begin
      if (valid[i] && (32'(count[i]) != $countones(
              targets[i]
          ) || 32'(count[i]) > MAX_TARGETS)) begin
        good = 1'b0;
      end
    end
    return good;
  endfunction

  a_unique_line :
  assert property (@(posedge clk) disable iff (checks_off) !duplicate_line(valid_q, info_q));

  a_free_count :
  assert property (@(posedge clk) disable iff (checks_off) 32'(free_count) == NUM_MSHRS - $countones(
      valid_q
  ));

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (checks_off) alloc |-> !valid_q[new_entry]);

  a_add_to_live :
  assert property (@(posedge clk) disable iff (checks_off)
      add_target |-> valid_q[add_entry] && 32'(count_q[add_entry]) < MAX_TARGETS);

  a_merge_to_live :
  assert property (@(posedge clk) disable iff (checks_off) set_merged |-> valid_q[merged_entry]);

  a_release_live :
  assert property (@(posedge clk) disable iff (checks_off) release_valid |-> valid_q[release_entry]);

  a_one_update :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {alloc, add_target, set_merged, release_valid}
  ));

  a_targets :
  assert property (@(posedge clk) disable iff (checks_off) targets_consistent(
      valid_q, count_q, target_valid_q
  ));

  // Stash fields of a live entry stay as its allocation wrote them
  for (genvar i = 0; i < NUM_MSHRS; i++) begin : g_entry
    a_stash_fixed :
    assert property (@(posedge clk) disable iff (checks_off)
        valid_q[i] |=> $stable({info_q[i].stash, info_q[i].stash_cost}));
  end

endmodule

bind bw_mshr bw_mshr_chk #(
    .NUM_MSHRS(NUM_MSHRS),
    .ENTRY_W  (ENTRY_W)
) u_bw_mshr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .valid_q       (valid_q),
    .info_q        (info_q),
    .count_q       (count_q),
    .target_valid_q(target_valid_q),
    .free_count    (free_count),
    .alloc         (alloc),
    .new_entry     (new_entry),
    .add_target    (add_target),
    .add_entry     (add_entry),
    .set_merged    (set_merged),
    .merged_entry  (merged_entry),
    .release_valid (release_valid),
    .release_entry (release_entry)
);
