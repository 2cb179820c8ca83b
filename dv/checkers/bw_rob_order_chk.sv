// Reorder entry assertions

module bw_rob_order_chk
  import bw_pkg::*;
#(
    parameter int unsigned ENTRIES = 128
) (
    input logic clk,
    input logic rst_n,
    input logic avail,
    input logic [ROB_W-1:0] entry,
    input logic alloc,
    input logic [AXI_ID_W-1:0] alloc_id,
    input logic alloc_err,
    input logic complete,
    input logic [ROB_W-1:0] complete_entry,
    input logic [ROB_W-1:0] query_entry,
    input logic bypass,
    input logic select_valid,
    input logic [ROB_W-1:0] select_entry,
    input logic take,
    input logic held,
    input logic [ROB_W-1:0] held_entry,
    input logic [ENTRIES-1:0] linked,
    input logic [ENTRIES-1:0] done,
    input logic [ENTRIES-1:0] waiting,
    input logic [ENTRIES-1:0][$clog2(ENTRIES)-1:0] prev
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

  localparam int unsigned AGE_W = 32;

  logic [ENTRIES-1:0] live_q;
  logic [ENTRIES-1:0] left_q;
  logic [ENTRIES-1:0] done_q;
  logic [ENTRIES-1:0][AXI_ID_W-1:0] id_q;
  logic [ENTRIES-1:0][AGE_W-1:0] age_q;
  logic [AGE_W-1:0] clock_q;
  logic select_leave;

  assign select_leave = select_valid && take;

  // Order and progress of every entry
  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  logic [INDEX_W-1:0] select_index;
  logic [INDEX_W-1:0] query_index;
  logic [INDEX_W-1:0] new_index;
  logic [ENTRIES-1:0] young_q;
  logic [ENTRIES-1:0] settled_q;
  logic [ENTRIES-1:0][INDEX_W:0] ahead_q;
  logic [ENTRIES-1:0][INDEX_W:0] starved_q;
  logic [ENTRIES-1:0] leaving;
  logic [INDEX_W:0] ahead_new;
  logic starving;

  assign select_index = select_entry[INDEX_W-1:0];
  assign query_index = query_entry[INDEX_W-1:0];
  assign new_index = entry[INDEX_W-1:0];

  always_comb begin
    ahead_new = '0;
    starving  = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      leaving[e] = (select_leave && select_index == INDEX_W'(e)) ||
          (bypass && query_index == INDEX_W'(e));
      if (live_q[e] && !leaving[e] && id_q[e] == alloc_id) begin
        ahead_new = ahead_new + 1'b1;
      end
      if (32'(starved_q[e]) >= ENTRIES) begin
        starving = 1'b1;
      end
    end
  end

  // Count the live entries of its ID ahead of each entry, and the takes that an answered entry at the
  // head of its ID sits out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      young_q <= '0;
      settled_q <= '0;
      starved_q <= '0;
    end else begin
      settled_q <= (settled_q | young_q) & ~leaving;
      young_q <= '0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        ahead_q[e] <= ahead_q[e]
            - (INDEX_W + 1)'(select_leave && live_q[e] && id_q[e] == id_q[select_index] &&
                             age_q[select_index] < age_q[e])
            - (INDEX_W + 1)'(bypass && live_q[e] && id_q[e] == id_q[query_index] &&
                             age_q[query_index] < age_q[e]);
        if (live_q[e] && done_q[e] && settled_q[e] && ahead_q[e] == '0 && take && !leaving[e]) begin
          starved_q[e] <= starved_q[e] + (INDEX_W + 1)'(32'(starved_q[e]) < ENTRIES);
        end else begin
          starved_q[e] <= '0;
        end
      end
      if (alloc && avail) begin
        young_q[new_index] <= 1'b1;
        settled_q[new_index] <= 1'b0;
        ahead_q[new_index] <= ahead_new;
      end
    end
  end

  a_select_answered :
  assert property (@(posedge clk) disable iff (checks_off)
      select_leave |-> live_q[select_index] && done_q[select_index]);
  a_bypass_unanswered :
  assert property (@(posedge clk) disable iff (checks_off)
      bypass |-> live_q[query_index] && !done_q[query_index]);
  a_select_in_order :
  assert property (@(posedge clk) disable iff (checks_off) select_leave |-> ahead_q[select_index] == '0);
  a_bypass_in_order :
  assert property (@(posedge clk) disable iff (checks_off) bypass |-> ahead_q[query_index] == '0);
  a_no_starving :
  assert property (@(posedge clk) disable iff (checks_off) !starving);

  // Leaves of entries released by the leave of the cycle before
  c_bypass_behind_leave :
  cover property (@(posedge clk) disable iff (checks_off) bypass && waiting[query_index]);
  c_select_behind_leave :
  cover property (@(posedge clk) disable iff (checks_off) select_leave && waiting[select_index]);

  a_alloc_avail :
  assert property (@(posedge clk) disable iff (checks_off) alloc |-> avail);
  a_offer_range :
  assert property (@(posedge clk) disable iff (checks_off) avail |-> 32'(entry) < ENTRIES);
  a_two_leaves_differ :
  assert property (@(posedge clk) disable iff (checks_off)
      select_leave && bypass |-> select_entry != query_entry);
  a_offer_not_held :
  assert property (@(posedge clk) disable iff (checks_off) avail && held |-> entry != held_entry);

  // The reorder proof lets an answer come from the cycle after allocation on, not sooner
  a_answer_after_alloc :
  assert property (@(posedge clk) disable iff (checks_off)
      complete && alloc && avail |-> complete_entry[INDEX_W-1:0] != new_index);

  // Shadow each entry from allocation to its single leave and check same-ID order
  // A waiting entry must wait on an older entry of its ID that is live or left in the cycle before,
  // or it would never leave. Once that entry has left, the waiting entry must be selectable at
  // once, so that a same-ID chain leaves at one entry per cycle, and it may leave by selection in
  // no other cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q  <= '0;
      left_q  <= '0;
      done_q  <= '0;
      clock_q <= '0;
    end else if (reset_seen) begin
      clock_q <= clock_q + 1;
      left_q  <= leaving;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (linked[e] && waiting[e]) begin
          a_wait_on_live :
          assert ((live_q[prev[e]] || left_q[prev[e]]) && id_q[prev[e]] == id_q[e] &&
                  age_q[prev[e]] < age_q[e])
          else
            $error(
                "entry %0d waits on entry %0d, which is not an older entry of its ID that is live or just left",
                e,
                prev[e]
            );
          if (done[e] && left_q[prev[e]]) begin
            a_ready_behind_leave :
            assert (select_valid)
            else
              $error(
                  "entry %0d is complete and its predecessor %0d left in the cycle before, but no entry is ready",
                  e,
                  prev[e]
              );
          end
        end
      end
      if (select_leave && waiting[select_index]) begin
        a_select_behind_leave :
        assert (left_q[prev[select_index]])
        else
          $error(
              "entry %0d selected while waiting on entry %0d, which did not leave in the cycle before",
              select_index,
              prev[select_index]
          );
      end
      if (alloc && avail) begin
        a_alloc_free :
        assert (!live_q[entry[$clog2(ENTRIES)-1:0]])
        else $error("entry %0d allocated while live", entry);
        live_q[entry[$clog2(ENTRIES)-1:0]] <= 1'b1;
        done_q[entry[$clog2(ENTRIES)-1:0]] <= alloc_err;
        id_q[entry[$clog2(ENTRIES)-1:0]]   <= alloc_id;
        age_q[entry[$clog2(ENTRIES)-1:0]]  <= clock_q;
      end
      if (complete) begin
        a_complete_live :
        assert (live_q[complete_entry[$clog2(
            ENTRIES
        )-1:0]] && !done_q[complete_entry[$clog2(
            ENTRIES
        )-1:0]])
        else $error("answer for entry %0d that is free or already answered", complete_entry);
        done_q[complete_entry[$clog2(ENTRIES)-1:0]] <= 1'b1;
      end
      if (select_leave) begin
        a_select_live :
        assert (live_q[select_entry[$clog2(
            ENTRIES
        )-1:0]] && done_q[select_entry[$clog2(
            ENTRIES
        )-1:0]])
        else $error("entry %0d left while free or incomplete", select_entry);
        for (int unsigned e = 0; e < ENTRIES; e++) begin
          a_select_order :
          assert (!(live_q[e] && id_q[e] == id_q[select_entry[$clog2(
              ENTRIES
          )-1:0]] && age_q[e] < age_q[select_entry[$clog2(
              ENTRIES
          )-1:0]]))
          else $error("entry %0d left ahead of older entry %0d of its ID", select_entry, e);
        end
        live_q[select_entry[$clog2(ENTRIES)-1:0]] <= 1'b0;
      end
      if (bypass) begin
        a_bypass_live :
        assert (live_q[query_entry[$clog2(
            ENTRIES
        )-1:0]] && !done_q[query_entry[$clog2(
            ENTRIES
        )-1:0]])
        else $error("entry %0d bypassed while free or already answered", query_entry);
        for (int unsigned e = 0; e < ENTRIES; e++) begin
          a_bypass_order :
          assert (!(live_q[e] && id_q[e] == id_q[query_entry[$clog2(
              ENTRIES
          )-1:0]] && age_q[e] < age_q[query_entry[$clog2(
              ENTRIES
          )-1:0]] && !(select_leave && 32'(select_entry) == e)))
          else $error("entry %0d bypassed ahead of older entry %0d of its ID", query_entry, e);
        end
        live_q[query_entry[$clog2(ENTRIES)-1:0]] <= 1'b0;
      end
    end
  end

endmodule

bind bw_rob_order bw_rob_order_chk #(
    .ENTRIES(ENTRIES)
) u_rob_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .avail(avail),
    .entry(entry),
    .alloc(alloc),
    .alloc_id(alloc_info.id),
    .alloc_err(alloc_info.err),
    .complete(complete),
    .complete_entry(complete_entry),
    .query_entry(query_entry),
    .bypass(bypass),
    .select_valid(select_valid),
    .select_entry(select_entry),
    .take(take),
    .held(held),
    .held_entry(held_entry),
    .linked(linked_q),
    .done(done_q),
    .waiting(wait_q),
    .prev(prev_q)
);
