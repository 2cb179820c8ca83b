// Reorder entry allocation and same-ID order

module bw_rob_order
  import bw_pkg::*;
#(
    parameter int unsigned ENTRIES = 128
) (
    input logic clk,
    input logic rst_n,

    output logic avail,
    output logic [ROB_W-1:0] entry,
    input logic alloc,
    input rob_info_t alloc_info,

    input logic complete,
    input logic [ROB_W-1:0] complete_entry,
    input logic complete_err,

    input logic [ROB_W-1:0] query_entry,
    output logic query_head,
    output rob_info_t query_info,
    input logic bypass,

    output logic select_valid,
    output logic [ROB_W-1:0] select_entry,
    output rob_info_t select_info,
    input logic take,

    input logic held,
    input logic [ROB_W-1:0] held_entry,
    output rob_info_t held_info
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;

  logic [ENTRIES-1:0] busy_q;
  logic [ENTRIES-1:0] linked_q;
  logic [ENTRIES-1:0] done_q;
  logic [ENTRIES-1:0] wait_q;
  logic [ENTRIES-1:0][INDEX_W-1:0] prev_q;
  rob_info_t [ENTRIES-1:0] info_q;
  logic [NUM_IDS-1:0][INDEX_W-1:0] tail_q;

  logic offer_valid_q;
  logic [INDEX_W-1:0] offer_q;
  logic [ENTRIES-1:0] offer_hot;
  logic [ENTRIES-1:0] held_hot;
  logic [INDEX_W-1:0] held_index;
  logic candidate_found;
  logic [INDEX_W-1:0] candidate;

  logic link_valid_q;
  logic [INDEX_W-1:0] link_entry_q;
  rob_info_t link_info_q;
  logic [NUM_IDS-1:0] tail_live_q;
  logic [NUM_IDS-1:0] tail_left;
  logic [INDEX_W-1:0] link_tail;
  logic link_behind;

  logic left_select_q;
  logic left_bypass_q;
  logic [INDEX_W-1:0] left_select_index_q;
  logic [INDEX_W-1:0] left_query_index_q;
  logic late_select_q;
  logic late_bypass_q;
  logic [INDEX_W-1:0] late_select_index_q;
  logic [INDEX_W-1:0] late_query_index_q;

  logic [ENTRIES-1:0] join_hot_q;
  rob_info_t join_info_q;
  logic [INDEX_W-1:0] join_tail_q;
  logic join_behind_q;
  logic [ENTRIES-1:0] released_select;
  logic [ENTRIES-1:0] released_bypass;
  logic [ENTRIES-1:0] released;

  logic answer_q;
  logic [INDEX_W-1:0] answer_index_q;
  logic answer_err_q;

  logic [ENTRIES-1:0] ready;
  logic [ENTRIES-1:0] behind_select;
  logic [ENTRIES-1:0] behind_bypass;
  logic [ENTRIES-1:0] behind_hot;
  logic [ENTRIES-1:0] round_robin_hot;
  logic [ENTRIES-1:0] priority_q;
  logic [ENTRIES-1:0] ready_upper;
  logic [ENTRIES-1:0] upper_first;
  logic [ENTRIES-1:0] lower_first;
  logic [ENTRIES-1:0] upper_through;
  logic [ENTRIES-1:0] lower_through;
  logic [ENTRIES-1:0] select_hot;
  logic [ENTRIES-1:0] priority_next;
  logic [INDEX_W-1:0] select_index;
  logic [$bits(rob_info_t)-1:0] select_bits;
  logic select_leave;
  logic [INDEX_W-1:0] query_index;
  logic bypass_leave;

  logic [INDEX_W-1:0] complete_index;
  logic [ENTRIES-1:0] answer_hot;
  logic [ENTRIES-1:0] bypass_hot;
  logic link_answer_err;
  logic [ENTRIES-1:0] answer_err;

  assign query_index = query_entry[INDEX_W-1:0];
  assign complete_index = complete_entry[INDEX_W-1:0];
  assign held_index = held_entry[INDEX_W-1:0];

  if (INDEX_W < ROB_W) begin : g_narrow
    logic unused_upper;
    assign unused_upper = ^{query_entry[ROB_W-1:INDEX_W], complete_entry[ROB_W-1:INDEX_W],
        held_entry[ROB_W-1:INDEX_W]};
  end

  assign select_leave = select_valid && take;
  assign bypass_leave = bypass;

  // Offer the next free entry, chosen a cycle ahead. A held entry has left but its record is still
  // read, so it is not offered until the hold ends.
  always_comb begin
    offer_hot = '0;
    offer_hot[offer_q] = offer_valid_q;
    held_hot = '0;
    held_hot[held_index] = held;
  end

  bw_pick_from #(
      .N(ENTRIES)
  ) u_free_pick (
      .req  (~busy_q & ~offer_hot & ~held_hot),
      .start('0),
      .found(candidate_found),
      .idx  (candidate)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_q <= '0;
    end else if (alloc || !offer_valid_q) begin
      offer_valid_q <= candidate_found;
      offer_q <= candidate;
    end
  end

  assign avail = offer_valid_q;
  assign entry = ROB_W'(offer_q);

  // Link a new entry in two steps after allocation. The first finds the youngest live entry of
  // its ID and makes the new entry the tail, the second joins the new entry behind it. Splitting
  // them keeps the tail lookup apart from the per-entry updates, which fan out to every entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
      link_entry_q <= '0;
    end else begin
      link_valid_q <= alloc && offer_valid_q;
      link_entry_q <= offer_q;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      link_info_q <= alloc_info;
    end
  end

  // Note the entries that left, for the entry flags a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_select_q <= 1'b0;
      left_bypass_q <= 1'b0;
    end else begin
      left_select_q <= select_leave;
      left_bypass_q <= bypass_leave;
    end
  end

  always_ff @(posedge clk) begin
    left_select_index_q <= select_index;
    left_query_index_q  <= query_index;
  end

  // Pass the leaves on to the tail live flags a cycle later still. The compares against the tail of
  // every ID would otherwise load the registers that release waiting entries, which feed the pick.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_select_q <= 1'b0;
      late_bypass_q <= 1'b0;
    end else begin
      late_select_q <= left_select_q;
      late_bypass_q <= left_bypass_q;
    end
  end

  always_ff @(posedge clk) begin
    late_select_index_q <= left_select_index_q;
    late_query_index_q  <= left_query_index_q;
  end

  // Clear the live flag of an ID whose tail left two cycles before. The clear lands before the
  // entry can be linked again, which takes at least three cycles after a leave.
  always_comb begin
    for (int unsigned i = 0; i < NUM_IDS; i++) begin
      tail_left[i] = (late_select_q && late_select_index_q == tail_q[i])
          || (late_bypass_q && late_query_index_q == tail_q[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_live_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_IDS; i++) begin
        if (link_valid_q && link_info_q.id == AXI_ID_W'(i)) begin
          tail_live_q[i] <= 1'b1;
        end else if (tail_left[i]) begin
          tail_live_q[i] <= 1'b0;
        end
      end
    end
  end

  // Find the tail. A tail that left in the two cycles before is not yet off its live flag, and one
  // that leaves in this cycle does not count either, because its successor would miss the leave.
  assign link_tail = tail_q[link_info_q.id];
  assign link_behind = tail_live_q[link_info_q.id]
      && !(late_select_q && late_select_index_q == link_tail)
      && !(late_bypass_q && late_query_index_q == link_tail)
      && !(left_select_q && left_select_index_q == link_tail)
      && !(left_bypass_q && left_query_index_q == link_tail)
      && !(select_leave && select_index == link_tail)
      && !(bypass_leave && query_index == link_tail);

  always_ff @(posedge clk) begin
    if (link_valid_q) begin
      tail_q[link_info_q.id] <= link_entry_q;
    end
  end

  // Hand the join its own registers, the entry as a one-hot vector
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      join_hot_q <= '0;
    end else begin
      join_hot_q <= '0;
      join_hot_q[link_entry_q] <= link_valid_q;
    end
  end

  // Register each answer before it reaches the entries. Its index comes straight from the response
  // crossbar, and the answer depends on the bypass decision, so decoding it to every entry in the
  // arrival cycle put that decision and a decode on one path into the done flags.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_q <= 1'b0;
    end else begin
      answer_q <= complete;
    end
  end

  always_ff @(posedge clk) begin
    answer_index_q <= complete_index;
    answer_err_q   <= complete_err;
  end

  // Carry an error answer that reaches the entries in the link cycle, because the join rewrites the
  // record. Only an answer in the allocation cycle gets here, which the slices never send.
  assign link_answer_err = answer_q && answer_err_q && answer_index_q == link_entry_q;

  always_ff @(posedge clk) begin
    if (link_valid_q) begin
      join_info_q <= link_info_q;
      join_info_q.err <= link_info_q.err || link_answer_err;
      join_tail_q <= link_tail;
      join_behind_q <= link_behind;
    end
  end

  // Release the successors of the entries that left in the cycle before
  // A released entry may be picked at once and its wait flag clears at the end of the cycle. A
  // joining entry takes the wait decided by the link step, which counts the tail's leaves up to the
  // link cycle, and a later leave of the tail is compared here against the predecessor that the
  // join writes.
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      released_select[e] = left_select_q && prev_q[e] == left_select_index_q;
      released_bypass[e] = left_bypass_q && prev_q[e] == left_query_index_q;
    end
  end

  assign released = released_select | released_bypass;

  // Decode the registered answer and bypass leave
  always_comb begin
    answer_hot = '0;
    answer_hot[answer_index_q] = answer_q;
    bypass_hot = '0;
    bypass_hot[left_query_index_q] = left_bypass_q;
  end

  // Entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q   <= '0;
      linked_q <= '0;
      done_q   <= '0;
      wait_q   <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (join_hot_q[e]) begin
          wait_q[e] <= join_behind_q;
        end else if (released[e]) begin
          wait_q[e] <= 1'b0;
        end
      end

      // Set done at a registered answer, and at the join only for an entry in error, because an
      // answer may already have come and the done flag of a free entry is low.
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (answer_hot[e]) begin
          done_q[e] <= 1'b1;
        end
        if (join_hot_q[e]) begin
          linked_q[e] <= 1'b1;
          if (join_info_q.err) begin
            done_q[e] <= 1'b1;
          end
        end
      end

      if (alloc && offer_valid_q) begin
        busy_q[offer_q] <= 1'b1;
      end

      // A selected entry leaves at once, from the one-hot pick. A bypassed entry is cleared a cycle
      // later from the registered leave: it is not done, so it cannot be selected in between, and
      // its busy flag keeps it from being offered.
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if ((select_leave && select_hot[e]) || bypass_hot[e]) begin
          busy_q[e]   <= 1'b0;
          linked_q[e] <= 1'b0;
          done_q[e]   <= 1'b0;
        end
      end
    end
  end

  // Keep the burst record and predecessor of each entry
  assign answer_err = answer_err_q ? answer_hot : '0;

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (join_hot_q[e]) begin
        prev_q[e] <= join_tail_q;
        info_q[e] <= join_info_q;
      end
      info_q[e].err <= (join_hot_q[e] ? join_info_q.err : info_q[e].err) || answer_err[e];
    end
  end

  // Find the complete entries at the head of their ID
  // A release counts only for a linked entry whose wait flag is set, and such an entry's prev_q
  // names the predecessor it waits for, whose index is not offered again before that release. A
  // free or joining entry may compare high against a stale prev_q, but its linked flag is low. Each
  // leave therefore releases at most one entry, so behind_select and behind_bypass are one-hot or
  // empty.
  assign ready = linked_q & done_q & ~wait_q;
  assign behind_select = linked_q & done_q & wait_q & released_select;
  assign behind_bypass = linked_q & done_q & wait_q & released_bypass;

  // Select round robin from a priority mask of the entries at or after the start, one register per
  // entry. The entry flags are cleared from the one-hot pick, because a start index decoded to every
  // entry, and a pick encoded and then decoded again, both fanned out to every entry on one path.
  assign ready_upper = ready & priority_q;
  assign upper_first = ready_upper & (~ready_upper + 1'b1);
  assign lower_first = ready & (~ready + 1'b1);
  assign round_robin_hot = (|ready_upper) ? upper_first : lower_first;

  // Take a released entry only while no other entry is ready. This keeps the release compare out of
  // the round-robin pick and costs the released entry at most that one cycle, after which it is
  // ready like any other. The start stays where it was.
  assign behind_hot = (|behind_select) ? behind_select : behind_bypass;
  assign select_hot = (|ready) ? round_robin_hot : behind_hot;

  for (genvar b = 0; b < INDEX_W; b++) begin : g_encode
    logic [ENTRIES-1:0] has_bit;
    for (genvar i = 0; i < ENTRIES; i++) begin : g_index
      assign has_bit[i] = ((i >> b) & 1) == 1;
    end
    assign select_index[b] = |(select_hot & has_bit);
  end

  // Start after the picked entry, or at entry 0 after the last one. The entries up to the pick are
  // found from the requests beside the pick rather than from it.
  assign upper_through = ready_upper ^ (ready_upper - 1'b1);
  assign lower_through = ready ^ (ready - 1'b1);
  assign priority_next = select_hot[ENTRIES-1] ? '1
      : ~((|ready_upper) ? upper_through : lower_through);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_q <= '1;
    end else if (select_leave && |ready) begin
      priority_q <= priority_next;
    end
  end

  // Read the record of the pick straight from the one-hot vector. Indexing by the encoded pick put
  // the encoder and a decode to every entry in front of the B register.
  always_comb begin
    select_bits = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      select_bits |= info_q[e] & {$bits(rob_info_t) {select_hot[e]}};
    end
  end

  assign select_valid = |{ready, behind_select, behind_bypass};
  assign select_entry = ROB_W'(select_index);
  assign select_info = rob_info_t'(select_bits);
  assign held_info = info_q[held_index];

  // Report whether an arriving line may go straight out
  assign query_head = linked_q[query_index] && (!wait_q[query_index] || released[query_index]);
  assign query_info = info_q[query_index];

endmodule
