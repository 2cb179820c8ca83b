// MSHR file proof harness

module bw_mshr_fv
  import bw_pkg::*;
  import bw_tag_pipe_pkg::*;
#(
    parameter int unsigned NUM_MSHRS = 3
) (
    input logic clk,
    input logic rst_n,
    input line_addr_t lookup_line,
    input logic [MSHR_W-1:0] info_idx,
    input logic [MSHR_W-1:0] entry_idx,
    input logic alloc,
    input mshr_info_t alloc_info,
    input logic alloc_target_valid,
    input target_t alloc_target,
    input logic add_target,
    input logic [MSHR_W-1:0] add_idx,
    input target_t add_data,
    input logic set_merged,
    input logic [MSHR_W-1:0] merged_idx,
    input logic release_valid,
    input logic [MSHR_W-1:0] release_idx
);

  logic [MSHR_W:0] free_count;
  logic lookup_hit;
  logic [MSHR_W-1:0] lookup_idx;
  mshr_info_t info;
  logic entry_valid;
  logic [TARGET_W:0] entry_count;
  logic [MAX_TARGETS-1:0] entry_target_valid;
  target_t [MAX_TARGETS-1:0] entry_targets;
  logic entry_merged;
  logic [MSHR_W-1:0] alloc_idx;

  bw_mshr #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_mshr (
      .clk               (clk),
      .rst_n             (rst_n),
      .free_count        (free_count),
      .lookup_line       (lookup_line),
      .lookup_hit        (lookup_hit),
      .lookup_idx        (lookup_idx),
      .info_idx          (info_idx),
      .info              (info),
      .entry_idx         (entry_idx),
      .entry_valid       (entry_valid),
      .entry_count       (entry_count),
      .entry_target_valid(entry_target_valid),
      .entry_targets     (entry_targets),
      .entry_merged      (entry_merged),
      .alloc             (alloc),
      .alloc_info        (alloc_info),
      .alloc_target_valid(alloc_target_valid),
      .alloc_target      (alloc_target),
      .alloc_idx         (alloc_idx),
      .add_target        (add_target),
      .add_idx           (add_idx),
      .add_data          (add_data),
      .set_merged        (set_merged),
      .merged_idx        (merged_idx),
      .release_valid     (release_valid),
      .release_idx       (release_idx)
  );

  // Outputs that no property reads
  logic unused_outputs;
  assign unused_outputs = ^{lookup_hit, lookup_idx, entry_valid, entry_count, entry_target_valid,
                            entry_targets, entry_merged};

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Shadow the live entries and the stash fields written at allocation
  logic [NUM_MSHRS-1:0] live_q;
  logic [NUM_MSHRS-1:0][TARGET_W:0] targets_q;
  logic [NUM_MSHRS-1:0] stash_q;
  cost_t [NUM_MSHRS-1:0] stash_cost_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
      targets_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_MSHRS; i++) begin
        if (alloc && alloc_idx == MSHR_W'(i)) begin
          live_q[i] <= 1'b1;
          targets_q[i] <= (TARGET_W + 1)'(alloc_target_valid);
          stash_q[i] <= alloc_info.stash;
          stash_cost_q[i] <= alloc_info.stash_cost;
        end
        if (add_target && add_idx == MSHR_W'(i)) begin
          targets_q[i] <= targets_q[i] + 1'b1;
        end
        if (release_valid && release_idx == MSHR_W'(i)) begin
          live_q[i] <= 1'b0;
        end
      end
    end
  end

  // Environment: the tag pipeline updates the file once per op, allocates only after admission
  // reserved a free entry, and merges into or releases only live entries
  logic add_live;
  logic merged_live;
  logic release_live;

  always_comb begin
    add_live = 1'b0;
    merged_live = 1'b0;
    release_live = 1'b0;
    for (int unsigned i = 0; i < NUM_MSHRS; i++) begin
      add_live |= add_idx == MSHR_W'(i) && live_q[i] && 32'(targets_q[i]) < MAX_TARGETS;
      merged_live |= merged_idx == MSHR_W'(i) && live_q[i];
      release_live |= release_idx == MSHR_W'(i) && live_q[i];
    end
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (32'(alloc) + 32'(add_target) + 32'(set_merged) + 32'(release_valid) <= 1);
    if (alloc) begin
      assume (free_count != '0);
    end
    if (add_target) begin
      assume (add_live);
    end
    if (set_merged) begin
      assume (merged_live);
    end
    if (release_valid) begin
      assume (release_live);
    end
  end

  // Properties
  logic info_live;
  logic [MSHR_W-1:0] info_entry;

  always_comb begin
    info_live = 1'b0;
    info_entry = '0;
    for (int unsigned i = 0; i < NUM_MSHRS; i++) begin
      if (info_idx == MSHR_W'(i) && live_q[i]) begin
        info_live = 1'b1;
        info_entry = MSHR_W'(i);
      end
    end
    if (started_q && rst_n) begin
      if (alloc) begin
        a_alloc_free : assert (32'(alloc_idx) < NUM_MSHRS && !live_q[alloc_idx]);
      end
      if (info_live) begin
        a_stash_fixed : assert (info.stash == stash_q[info_entry] &&
                                info.stash_cost == stash_cost_q[info_entry]);
      end
    end
  end

endmodule
