// MSHR file

module bw_mshr
  import bw_pkg::*;
  import bw_tag_pipe_pkg::*;
#(
    parameter  int unsigned NUM_MSHRS = 48,
    localparam int unsigned ENTRY_W   = $clog2(NUM_MSHRS)
) (
    input logic clk,
    input logic rst_n,

    // Free entries for admission
    output logic [MSHR_W:0] free_count,

    // Stage C line match
    input  line_addr_t              lookup_line,
    output logic                    lookup_hit,
    output logic       [MSHR_W-1:0] lookup_idx,

    // Fixed fields for a fill op at arbitration
    input  logic       [MSHR_W-1:0] info_idx,
    output mshr_info_t              info,

    // Live fields for stage D
    input  logic    [     MSHR_W-1:0] entry_idx,
    output logic                      entry_valid,
    output logic    [     TARGET_W:0] entry_count,
    output logic    [MAX_TARGETS-1:0] entry_target_valid,
    output target_t [MAX_TARGETS-1:0] entry_targets,
    output logic                      entry_merged,

    // Stage D allocation
    input  logic                    alloc,
    input  mshr_info_t              alloc_info,
    input  logic                    alloc_target_valid,
    input  target_t                 alloc_target,
    output logic       [MSHR_W-1:0] alloc_idx,

    // Stage D merges
    input logic                 add_target,
    input logic    [MSHR_W-1:0] add_idx,
    input target_t              add_data,
    input logic                 set_merged,
    input logic    [MSHR_W-1:0] merged_idx,

    // Stage D release by the fill op
    input logic              release_valid,
    input logic [MSHR_W-1:0] release_idx
);

  logic [NUM_MSHRS-1:0] valid_q;
  mshr_info_t [NUM_MSHRS-1:0] info_q;
  logic [NUM_MSHRS-1:0][TARGET_W:0] count_q;
  logic [NUM_MSHRS-1:0][MAX_TARGETS-1:0] target_valid_q;
  target_t [NUM_MSHRS-1:0][MAX_TARGETS-1:0] targets_q;
  logic [NUM_MSHRS-1:0] merged_q;
  logic [MSHR_W:0] free_count_q;

  logic [ENTRY_W-1:0] info_entry;
  logic [ENTRY_W-1:0] read_entry;
  logic [ENTRY_W-1:0] new_entry;
  logic [ENTRY_W-1:0] add_entry;
  logic [ENTRY_W-1:0] merged_entry;
  logic [ENTRY_W-1:0] release_entry;
  logic unused_index;

  // Narrow indices to the file size
  assign info_entry = info_idx[ENTRY_W-1:0];
  assign read_entry = entry_idx[ENTRY_W-1:0];
  assign add_entry = add_idx[ENTRY_W-1:0];
  assign merged_entry = merged_idx[ENTRY_W-1:0];
  assign release_entry = release_idx[ENTRY_W-1:0];
  assign unused_index = ^{info_idx, entry_idx, add_idx, merged_idx, release_idx};

  // Match lines
  logic [NUM_MSHRS-1:0] match;
  always_comb begin
    lookup_idx = '0;
    for (int unsigned i = 0; i < NUM_MSHRS; i++) begin
      match[i] = valid_q[i] && info_q[i].line == lookup_line;
      if (match[i]) begin
        lookup_idx = MSHR_W'(i);
      end
    end
  end
  assign lookup_hit = |match;

  // Read ports. Every access by index is guarded by a compare with NUM_MSHRS, so that no read or
  // write passes the end of the file when NUM_MSHRS is not a power of two.
  always_comb begin
    info = '0;
    if (32'(info_entry) < NUM_MSHRS) begin
      info = info_q[info_entry];
    end
  end

  always_comb begin
    entry_valid = 1'b0;
    entry_count = '0;
    entry_target_valid = '0;
    entry_targets = '0;
    entry_merged = 1'b0;
    if (32'(read_entry) < NUM_MSHRS) begin
      entry_valid = valid_q[read_entry];
      entry_count = count_q[read_entry];
      entry_target_valid = target_valid_q[read_entry];
      entry_targets = targets_q[read_entry];
      entry_merged = merged_q[read_entry];
    end
  end

  // Count the targets of the entry that takes one
  logic [TARGET_W:0] add_count;
  assign add_count = 32'(add_entry) < NUM_MSHRS ? count_q[add_entry] : '0;

  // Offer the lowest free entry
  always_comb begin
    new_entry = '0;
    for (int i = NUM_MSHRS - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        new_entry = ENTRY_W'(i);
      end
    end
  end
  assign alloc_idx = MSHR_W'(new_entry);

  // Track the free count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count_q <= (MSHR_W + 1)'(NUM_MSHRS);
    end else if (alloc && !release_valid) begin
      free_count_q <= free_count_q - 1'b1;
    end else if (release_valid && !alloc) begin
      free_count_q <= free_count_q + 1'b1;
    end
  end
  assign free_count = free_count_q;

  // Update entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      count_q <= '0;
      target_valid_q <= '0;
      merged_q <= '0;
    end else begin
      if (alloc && 32'(new_entry) < NUM_MSHRS) begin
        valid_q[new_entry] <= 1'b1;
        count_q[new_entry] <= alloc_target_valid ? (TARGET_W + 1)'(1) : '0;
        target_valid_q[new_entry] <= MAX_TARGETS'(alloc_target_valid);
        merged_q[new_entry] <= 1'b0;
      end
      if (add_target && 32'(add_entry) < NUM_MSHRS) begin
        count_q[add_entry] <= add_count + 1'b1;
        target_valid_q[add_entry][add_count[TARGET_W-1:0]] <= 1'b1;
      end
      if (set_merged && 32'(merged_entry) < NUM_MSHRS) begin
        merged_q[merged_entry] <= 1'b1;
      end
      if (release_valid && 32'(release_entry) < NUM_MSHRS) begin
        valid_q[release_entry] <= 1'b0;
      end
    end
  end

  // Entry payload
  always_ff @(posedge clk) begin
    if (alloc && 32'(new_entry) < NUM_MSHRS) begin
      info_q[new_entry] <= alloc_info;
      targets_q[new_entry][0] <= alloc_target;
    end
    if (add_target && 32'(add_entry) < NUM_MSHRS) begin
      targets_q[add_entry][add_count[TARGET_W-1:0]] <= add_data;
    end
  end

endmodule
