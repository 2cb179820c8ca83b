// Reorder entry proof harness

module bw_rob_order_fv
  import bw_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned ID_BITS = 1,
    parameter int unsigned IDS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic alloc,
    input rob_info_t alloc_fields,
    input logic [ID_BITS-1:0] alloc_id,
    input logic arrive,
    input logic [$clog2(ENTRIES)-1:0] arrive_index,
    input logic arrive_err,
    input logic cur_free
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  logic avail;
  rob_info_t alloc_info;
  logic [ROB_W-1:0] arrive_entry;
  logic [ROB_W-1:0] entry;
  logic complete;
  logic bypass;
  logic query_head;
  rob_info_t query_info;
  logic select_valid;
  logic [ROB_W-1:0] select_entry;
  rob_info_t select_info;
  logic take;
  logic held_q;
  logic [ROB_W-1:0] held_entry_q;
  rob_info_t held_info;
  logic stage_load;

  // Use a few IDs only
  always_comb begin
    alloc_info = alloc_fields;
    alloc_info.id = AXI_ID_W'(alloc_id);
  end
  assign arrive_entry = ROB_W'(arrive_index);

  // Stage the selected entry and let an arriving line pass only while the stage is empty, as the
  // response unit does. The R register takes a burst whenever cur_free is high.
  assign stage_load = held_q && cur_free;
  assign take = select_valid && (!held_q || stage_load);
  assign bypass = arrive && query_head && cur_free && !held_q;
  assign complete = arrive && !bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else if (take) begin
      held_q <= 1'b1;
    end else if (stage_load) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      held_entry_q <= select_entry;
    end
  end

  bw_rob_order #(
      .ENTRIES(ENTRIES)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .avail         (avail),
      .entry         (entry),
      .alloc         (alloc),
      .alloc_info    (alloc_info),
      .complete      (complete),
      .complete_entry(arrive_entry),
      .complete_err  (arrive_err),
      .query_entry   (arrive_entry),
      .query_head    (query_head),
      .query_info    (query_info),
      .bypass        (bypass),
      .select_valid  (select_valid),
      .select_entry  (select_entry),
      .select_info   (select_info),
      .take          (take),
      .held          (held_q),
      .held_entry    (held_entry_q),
      .held_info     (held_info)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Shadow every entry from allocation to its leave
  logic [ENTRIES-1:0] live_q;
  logic [ENTRIES-1:0] answered_q;
  logic [ENTRIES-1:0] ripe_q;
  logic [ENTRIES-1:0] gone_q;
  logic [ENTRIES-1:0] settled_q;
  logic [ENTRIES-1:0] young_q;
  logic [ENTRIES-1:0] joining_q;
  logic [ENTRIES-1:0][ID_BITS-1:0] id_q;
  logic [ENTRIES-1:0] err_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_q;
  logic [ENTRIES-1:0][INDEX_W:0] starved_q;
  logic [ENTRIES-1:0] eligible;
  logic [ENTRIES-1:0] first;
  logic [ENTRIES-1:0] behind_leave;
  logic [ENTRIES-1:0] leaving;
  logic select_leave;
  logic [INDEX_W-1:0] new_index;
  logic [INDEX_W-1:0] select_index;
  logic unused_info;

  assign select_leave = select_valid && take;
  assign new_index = entry[INDEX_W-1:0];
  assign select_index = select_entry[INDEX_W-1:0];
  assign unused_info = ^{query_info, select_info[$bits(rob_info_t)-1:1], held_info[$bits(rob_info_t)-1:1]};

  // An entry is eligible once it is linked, its answer came two cycles ago or it is in error, and no
  // older entry of its ID is live. The unit registers answers before they reach the entry flags, but
  // an entry whose predecessor left in the cycle before is eligible.
  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      leaving[e] = (select_leave && 32'(select_entry) == e) || (bypass && 32'(arrive_entry) == e);
      first[e] = 1'b1;
      behind_leave[e] = 1'b0;
      for (int unsigned o = 0; o < ENTRIES; o++) begin
        if (live_q[o] && older_q[o][e] && id_q[o] == id_q[e]) begin
          first[e] = 1'b0;
        end
        if (gone_q[o] && older_q[o][e] && id_q[o] == id_q[e]) begin
          behind_leave[e] = 1'b1;
        end
      end
      eligible[e] = live_q[e] && ripe_q[e] && settled_q[e] && first[e];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
      answered_q <= '0;
      ripe_q <= '0;
      gone_q <= '0;
      settled_q <= '0;
      young_q <= '0;
      joining_q <= '0;
      older_q <= '0;
      starved_q <= '0;
    end else begin
      settled_q <= settled_q | (live_q & joining_q);
      joining_q <= live_q & young_q;
      ripe_q <= answered_q & live_q & ~leaving;
      gone_q <= leaving;
      young_q <= '0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        starved_q[e] <= eligible[e] && take && !leaving[e] ? starved_q[e] + 1'b1 : '0;
        if (leaving[e]) begin
          live_q[e] <= 1'b0;
          settled_q[e] <= 1'b0;
        end
      end
      if (arrive) begin
        answered_q[arrive_index] <= 1'b1;
        err_q[arrive_index] <= err_q[arrive_index] || arrive_err;
      end
      if (alloc && avail) begin
        live_q[new_index] <= 1'b1;
        answered_q[new_index] <= alloc_info.err;
        young_q[new_index] <= 1'b1;
        joining_q[new_index] <= 1'b0;
        settled_q[new_index] <= 1'b0;
        id_q[new_index] <= alloc_id;
        err_q[new_index] <= alloc_info.err;
        for (int unsigned o = 0; o < ENTRIES; o++) begin
          older_q[o][new_index] <= live_q[o] && !leaving[o];
          older_q[new_index][o] <= 1'b0;
        end
      end
    end
  end

  // Environment: the ingress allocates only what is offered, and the slice answers a live entry once,
  // at any cycle after its allocation
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (!alloc || avail);
    assume (32'(alloc_id) < IDS);
    if (arrive) begin
      assume (32'(arrive_index) < ENTRIES && live_q[arrive_index] && !answered_q[arrive_index]);
    end
  end

  // Properties
  always_comb begin
    if (started_q && rst_n) begin
      if (alloc && avail) begin
        a_offer_free : assert (32'(entry) < ENTRIES && !live_q[new_index]);
      end
      if (avail && held_q) begin
        a_offer_not_held : assert (entry != held_entry_q);
      end
      if (select_leave) begin
        a_select_answered : assert (32'(select_entry) < ENTRIES && live_q[select_index] &&
                                    answered_q[select_index]);
        a_select_err : assert (select_info.err == err_q[select_index]);
        a_select_id : assert (select_info.id == AXI_ID_W'(id_q[select_index]));
      end
      if (held_q) begin
        a_held_err : assert (held_info.err == err_q[held_entry_q[INDEX_W-1:0]]);
      end
      if (bypass) begin
        a_bypass_live : assert (live_q[arrive_index] && !answered_q[arrive_index]);
      end
      if (select_leave && bypass) begin
        a_one_leave_each : assert (select_entry != arrive_entry);
      end
      // Report the head for a line whose older entries have left, even while its wait flag is set
      if (arrive && settled_q[arrive_index] && first[arrive_index]) begin
        a_head_when_first : assert (query_head);
      end
      if (|eligible) begin
        a_ready_when_eligible : assert (select_valid);
      end
      // Let a same-ID chain in the RAM leave at one entry per cycle
      if (|(eligible & behind_leave) && (!held_q || cur_free)) begin
        a_leave_behind_leave : assert (select_leave);
      end
    end
  end

  for (genvar o = 0; o < ENTRIES; o++) begin : g_entry
    always_comb begin
      if (started_q && rst_n) begin
        if (select_leave) begin
          a_select_order : assert (!(live_q[o] && older_q[o][select_index] &&
                                     id_q[o] == id_q[select_index]));
        end
        if (bypass) begin
          a_bypass_order : assert (!(live_q[o] && older_q[o][arrive_index] &&
                                     id_q[o] == id_q[arrive_index]));
        end
        a_no_starving : assert (32'(starved_q[o]) < ENTRIES);
      end
    end
  end

endmodule
