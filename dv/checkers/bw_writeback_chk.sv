// Write-back buffer and memory master checker

module bw_writeback_chk #(
    parameter int unsigned NUM_MSHRS = 48
) (
    input logic clk,
    input logic rst_n,
    // Memory port
    input logic awvalid,
    input logic awready,
    input logic [bw_pkg::MEM_ID_W-1:0] awid,
    input logic [bw_pkg::ADDR_W-1:0] awaddr,
    input logic [bw_pkg::AXI_LEN_W-1:0] awlen,
    input logic [bw_pkg::AXI_SIZE_W-1:0] awsize,
    input logic [bw_pkg::AXI_BURST_W-1:0] awburst,
    input logic wvalid,
    input logic wready,
    input logic [bw_pkg::DATA_W-1:0] wdata,
    input logic [bw_pkg::STRB_W-1:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,
    input logic [bw_pkg::MEM_ID_W-1:0] bid,
    input logic arvalid,
    input logic arready,
    input logic [bw_pkg::MEM_ID_W-1:0] arid,
    input logic [bw_pkg::ADDR_W-1:0] araddr,
    input logic [bw_pkg::AXI_LEN_W-1:0] arlen,
    input logic [bw_pkg::AXI_SIZE_W-1:0] arsize,
    input logic [bw_pkg::AXI_BURST_W-1:0] arburst,
    input logic rvalid,
    input logic rready,
    input logic [bw_pkg::MEM_ID_W-1:0] rid,
    input logic rlast,
    // Pipeline side
    input logic [bw_pkg::WB_W:0] free_count,
    input logic match_valid,
    input bw_pkg::line_addr_t match_line,
    input logic advance,
    input logic match_hit,
    input logic [bw_pkg::WB_W-1:0] match_entry,
    input logic alloc,
    input logic [bw_pkg::WB_W-1:0] alloc_entry,
    input logic data_valid,
    input logic [bw_pkg::WB_W-1:0] data_entry,
    input logic fetch_valid,
    input bw_pkg::fetch_t fetch,
    // Entry state
    input logic [bw_pkg::WB_ENTRIES-1:0] free,
    input logic [bw_pkg::WB_ENTRIES-1:0] matchable,
    input logic [bw_pkg::WB_ENTRIES-1:0] has_data,
    input logic [bw_pkg::WB_ENTRIES-1:0] newest,
    input bw_pkg::line_addr_t line[bw_pkg::WB_ENTRIES],
    input logic read_in_ready,
    input logic copy_in_ready,
    input logic [bw_pkg::WB_ENTRIES-1:0] busy,
    input logic [bw_pkg::WB_ENTRIES-1:0] findable,
    input logic [$clog2(NUM_MSHRS + 1)-1:0] copies[bw_pkg::WB_ENTRIES],
    // Fill buffer writes and reports
    input logic fb_valid,
    input bw_pkg::fill_src_e fb_source,
    input logic [bw_pkg::MSHR_W-1:0] fb_idx,
    input logic fb_last,
    input logic wb_err_valid,
    input bw_pkg::mem_stray_t stray,
    // Queue depth weighting
    input bw_pkg::weight_t weight,
    input bw_pkg::depth_t in_flight,
    input logic [NUM_MSHRS-1:0] read_wait,
    input logic [bw_pkg::WB_ENTRIES-1:0] aw_sent,
    input bw_pkg::depth_t fb_depth,
    input bw_pkg::weight_t fb_weight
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
  logic edge_seen = 1'b0;
  logic checks_off;

  assign checks_off = !rst_n || !running_q;

  always_ff @(posedge clk) begin
    edge_seen <= 1'b1;
    reset_lows_q <= rst_n ? '0 : reset_lows_q + 2'(reset_lows_q != '1);
    if (!rst_n && reset_lows_q == '1) begin
      reset_seen <= 1'b1;
    end
    running_q <= reset_seen && rst_n;
  end

  localparam int unsigned IDS = 2 ** MEM_ID_W;

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic r_fire;
  logic b_fire;
  logic [IDS-1:0] write_open_q;
  logic [IDS-1:0] write_sent_q;
  logic [IDS-1:0] read_open_q;
  logic [IDS-1:0] read_upper_q;
  line_addr_t write_line_q[IDS];
  logic upper_beat_q;
  logic unused_inputs;
  logic w_last_fire;
  logic [MEM_ID_W-1:0] w_id;
  logic r_taken;
  logic b_taken;

  assign unused_inputs = ^{fetch.requester, rlast};

  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign ar_fire = arvalid && arready;
  assign r_fire = rvalid && rready;
  assign b_fire = bvalid && bready;

  // Name the write of each W burst by AW order. Its last beat can come before its AW handshake,
  // and then belongs to the AW on the channel.
  localparam int unsigned ORDER_W = WB_W + 1;

  logic [ORDER_W-1:0] aw_seq_q;
  logic [ORDER_W-1:0] w_seq_q;
  logic [MEM_ID_W-1:0] aw_ids_q[2**ORDER_W];

  assign w_last_fire = w_fire && wlast;
  assign w_id = w_seq_q != aw_seq_q ? aw_ids_q[w_seq_q] : awid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_seq_q <= '0;
      w_seq_q  <= '0;
    end else begin
      aw_seq_q <= aw_seq_q + ORDER_W'(aw_fire);
      w_seq_q  <= w_seq_q + ORDER_W'(w_last_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_ids_q[aw_seq_q] <= awid;
    end
  end

  // A response is taken only when its ID waits for one. Reads count two beats and ignore rlast.
  logic r_second;

  assign r_taken = r_fire && 32'(rid) < NUM_MSHRS && read_open_q[rid];
  assign r_second = read_upper_q[rid];
  assign b_taken = b_fire && 32'(bid) < WB_ENTRIES && write_open_q[bid] && write_sent_q[bid];

  // Track bursts in flight at the memory port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open_q <= '0;
      write_sent_q <= '0;
      read_open_q  <= '0;
      read_upper_q <= '0;
      upper_beat_q <= 1'b0;
    end else begin
      if (b_taken) begin
        write_open_q[bid] <= 1'b0;
        write_sent_q[bid] <= 1'b0;
      end
      if (aw_fire) begin
        write_open_q[awid] <= 1'b1;
      end
      if (w_last_fire) begin
        write_sent_q[w_id] <= 1'b1;
      end
      if (r_taken) begin
        read_open_q[rid]  <= !read_upper_q[rid];
        read_upper_q[rid] <= !read_upper_q[rid];
      end
      if (ar_fire) begin
        read_open_q[arid]  <= 1'b1;
        read_upper_q[arid] <= 1'b0;
      end
      if (w_fire) begin
        upper_beat_q <= !wlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      write_line_q[awid] <= awaddr[ADDR_W-1:OFFSET_W];
    end
  end

  // Outputs out of reset
  // The reset edge must itself follow an edge, because the simulator may take an edge at time 0 from
  // random state, and the outputs after that edge are not yet defined.
  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && $past(edge_seen && !rst_n) |-> !awvalid && !wvalid && !arvalid);

  a_ready_tied :
  assert property (@(posedge clk) disable iff (checks_off) rready && bready);

  // Handshakes hold their payload
  a_aw_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (checks_off) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (checks_off)
      arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));

  // Line bursts only
  logic aw_shape_ok;
  logic ar_shape_ok;

  assign aw_shape_ok = awlen == AXI_LEN_W'(1) && awsize == AXI_SIZE_W'(5) &&
      awburst == BURST_INCR && awaddr[OFFSET_W-1:0] == '0 && 32'(awid) < WB_ENTRIES;
  assign ar_shape_ok = arlen == AXI_LEN_W'(1) && arsize == AXI_SIZE_W'(5) &&
      arburst == BURST_INCR && araddr[OFFSET_W-1:0] == '0 && 32'(arid) < NUM_MSHRS;

  a_aw_shape :
  assert property (@(posedge clk) disable iff (checks_off) awvalid |-> aw_shape_ok);

  a_ar_shape :
  assert property (@(posedge clk) disable iff (checks_off) arvalid |-> ar_shape_ok);

  a_w_last :
  assert property (@(posedge clk) disable iff (checks_off) wvalid |-> wlast == upper_beat_q);

  // IDs are never reused while open
  a_aw_id_free :
  assert property (@(posedge clk) disable iff (checks_off) aw_fire |-> !write_open_q[awid]);

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (checks_off) ar_fire |-> !read_open_q[arid]);

  // A W burst before its AW handshake belongs to the AW on the channel
  a_w_ahead :
  assert property (@(posedge clk) disable iff (checks_off)
      w_last_fire && w_seq_q == aw_seq_q |-> awvalid);

  // Taken beats reach the fill buffers in the next cycle, and dropped ones never do
  a_r_taken :
  assert property (@(posedge clk) disable iff (checks_off)
      r_taken |=> fb_valid && fb_source == SRC_MEM && fb_idx == MSHR_W'($past(
      rid
  )) && fb_last == $past(
      r_second
  ));

  a_r_dropped :
  assert property (@(posedge clk) disable iff (checks_off)
      !r_taken |=> !(fb_valid && fb_source == SRC_MEM));

  // Dropped responses are reported with their ID in the next cycle, and nothing else is
  a_r_report :
  assert property (@(posedge clk) disable iff (checks_off)
      r_fire && !r_taken |=> stray.r_valid && stray.r_id == $past(
      rid
  ));

  a_r_no_report :
  assert property (@(posedge clk) disable iff (checks_off)
      !(r_fire && !r_taken) |=> !stray.r_valid);

  a_b_report :
  assert property (@(posedge clk) disable iff (checks_off)
      b_fire && !b_taken |=> stray.b_valid && stray.b_id == $past(
      bid
  ));

  a_b_no_report :
  assert property (@(posedge clk) disable iff (checks_off)
      !(b_fire && !b_taken) |=> !stray.b_valid);

  // A dropped B logs no write-back error
  a_b_dropped_no_error :
  assert property (@(posedge clk) disable iff (checks_off) !b_taken |=> !wb_err_valid);

  // Never two writes of one line in flight
  always_comb begin
    if (reset_seen && rst_n && aw_fire) begin
      for (int unsigned id = 0; id < WB_ENTRIES; id++) begin
        a_one_write_per_line :
        assert (!(write_open_q[id] && write_line_q[id] == awaddr[ADDR_W-1:OFFSET_W]));
      end
    end
  end

  // Buffer use by the pipeline
  a_alloc_room :
  assert property (@(posedge clk) disable iff (checks_off) alloc |-> free_count != '0);

  a_data_expected :
  assert property (@(posedge clk) disable iff (checks_off)
      data_valid |-> matchable[data_entry] && !has_data[data_entry]);

  a_copy_source :
  assert property (@(posedge clk) disable iff (checks_off)
      fetch_valid && fetch.src == SRC_WBUF |->
      matchable[fetch.wb_entry] || has_data[fetch.wb_entry]);

  // A copy is ordered no later than one cycle after the entry's B
  a_copy_window :
  assert property (@(posedge clk) disable iff (checks_off)
      fetch_valid && fetch.src == SRC_WBUF |-> findable[fetch.wb_entry]);

  a_order_room :
  assert property (@(posedge clk) disable iff (checks_off)
      fetch_valid |->
      (fetch.src != SRC_MEM || read_in_ready) && (fetch.src != SRC_WBUF || copy_in_ready));

  a_fetch_mshr :
  assert property (@(posedge clk) disable iff (checks_off)
      fetch_valid && (fetch.src == SRC_MEM || fetch.src == SRC_WBUF) |->
      32'(fetch.mshr) < NUM_MSHRS);

  // Keep each entry owed from its allocation to the B of its write
  logic [WB_ENTRIES-1:0] owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      if (b_taken) begin
        owed_q[bid[WB_W-1:0]] <= 1'b0;
      end
      if (alloc) begin
        owed_q[alloc_entry] <= 1'b1;
      end
    end
  end

  a_alloc_not_owed :
  assert property (@(posedge clk) disable iff (checks_off) alloc |-> !owed_q[alloc_entry]);

  a_free_not_owed :
  assert property (@(posedge clk) disable iff (checks_off) (owed_q & free) == '0);


  // Busy from the cycle after allocation, and low in the cycle after the B
  for (genvar e = 0; e < WB_ENTRIES; e++) begin : g_busy
    a_busy_alloc :
    assert property (@(posedge clk) disable iff (checks_off)
        alloc && alloc_entry == WB_W'(e) |=> busy[e]);

    a_busy_b :
    assert property (@(posedge clk) disable iff (checks_off)
        b_taken && bid == MEM_ID_W'(e) |=> !busy[e]);

    // A written entry leaves its write only for a taken B, so a dropped one changes no entry
    a_write_ends_at_b :
    assert property (@(posedge clk) disable iff (checks_off)
        matchable[e] && has_data[e] && !(b_taken && bid == MEM_ID_W'(e)) |=> matchable[e]);
  end

  // A line in the buffer is never read from memory, and has one newest entry
  always_comb begin
    if (reset_seen && rst_n) begin
      for (int unsigned entry = 0; entry < WB_ENTRIES; entry++) begin
        if (fetch_valid && fetch.src == SRC_MEM) begin
          a_no_stale_read : assert (!(matchable[entry] && line[entry] == fetch.line));
        end
        for (int unsigned other = entry + 1; other < WB_ENTRIES; other++) begin
          a_one_newest :
          assert (!(matchable[entry] && newest[entry] && matchable[other] && newest[other] &&
                    line[entry] == line[other]));
        end
      end
    end
  end

  // Stage C holds its op while the pipeline stands
  a_match_held :
  assert property (@(posedge clk) disable iff (checks_off)
      !advance |=> $stable(match_valid) && $stable(match_line));

  // Follow the op that stage D took from stage C, with the entry it matched there
  logic d_valid_q;
  line_addr_t d_line_q;
  logic d_hit_q;
  logic [WB_W-1:0] d_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else if (advance) begin
      d_valid_q <= match_valid;
    end
    if (advance) begin
      d_line_q  <= match_line;
      d_hit_q   <= match_hit;
      d_entry_q <= match_entry;
    end
  end

  // Free a drained entry at once when no copy and no valid op in C or D needs it
  for (genvar e = 0; e < WB_ENTRIES; e++) begin : g_release
    logic drained;
    logic copy_ordered;
    logic named;

    assign drained = has_data[e] && !matchable[e];
    assign copy_ordered = fetch_valid && fetch.src == SRC_WBUF && fetch.wb_entry == WB_W'(e);
    assign named = (match_valid && line[e] == match_line) || (d_valid_q && line[e] == d_line_q);

    a_drained_free :
    assert property (@(posedge clk) disable iff (checks_off)
        drained && copies[e] == '0 && !copy_ordered && !named |=> free[e]);

    a_d_entry_kept :
    assert property (@(posedge clk) disable iff (checks_off)
        d_valid_q && d_hit_q && d_entry_q == WB_W'(e) && !free[e] |=> !free[e]);
  end

  // Count the reads and writes in flight from the port's own windows
  localparam int unsigned IN_FLIGHT_BOUND = NUM_MSHRS + WB_ENTRIES;

  logic [IN_FLIGHT_W:0] waiting;
  logic [IN_FLIGHT_W:0] open_count;
  depth_t depth_q[IDS];
  depth_t r_depth;

  assign r_depth = depth_q[rid];

  assign waiting = (IN_FLIGHT_W + 1)'($countones(read_wait)) +
      (IN_FLIGHT_W + 1)'($countones(aw_sent));
  assign open_count = (IN_FLIGHT_W + 1)'($countones(read_open_q)) +
      (IN_FLIGHT_W + 1)'($countones(write_open_q));

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      depth_q[arid] <= depth_t'(open_count);
    end
  end

  a_in_flight_waiting :
  assert property (@(posedge clk) disable iff (checks_off)
      (IN_FLIGHT_W + 1)'(in_flight) == waiting);

  a_in_flight_open :
  assert property (@(posedge clk) disable iff (checks_off)
      (IN_FLIGHT_W + 1)'(in_flight) == open_count);

  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (checks_off) 32'(in_flight) <= IN_FLIGHT_BOUND);

  // A fill event carries the depth of its read and the weight of its last beat's cycle
  a_fill_depth :
  assert property (@(posedge clk) disable iff (checks_off)
      r_taken && r_second |=> fb_depth == $past(
      r_depth
  ) && fb_weight == $past(
      weight
  ));

endmodule

bind bw_writeback bw_writeback_chk #(
    .NUM_MSHRS(NUM_MSHRS)
) u_bw_writeback_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .awvalid      (mem.awvalid),
    .awready      (mem.awready),
    .awid         (mem.awid),
    .awaddr       (mem.awaddr),
    .awlen        (mem.awlen),
    .awsize       (mem.awsize),
    .awburst      (mem.awburst),
    .wvalid       (mem.wvalid),
    .wready       (mem.wready),
    .wdata        (mem.wdata),
    .wstrb        (mem.wstrb),
    .wlast        (mem.wlast),
    .bvalid       (mem.bvalid),
    .bready       (mem.bready),
    .bid          (mem.bid),
    .arvalid      (mem.arvalid),
    .arready      (mem.arready),
    .arid         (mem.arid),
    .araddr       (mem.araddr),
    .arlen        (mem.arlen),
    .arsize       (mem.arsize),
    .arburst      (mem.arburst),
    .rvalid       (mem.rvalid),
    .rready       (mem.rready),
    .rid          (mem.rid),
    .rlast        (mem.rlast),
    .free_count   (pipe.free_count),
    .match_valid  (pipe.match_valid),
    .match_line   (pipe.match_line),
    .advance      (pipe.advance),
    .match_hit    (pipe.match_hit),
    .match_entry  (pipe.match_entry),
    .alloc        (pipe.alloc),
    .alloc_entry  (pipe.alloc_entry),
    .data_valid   (pipe.data_valid),
    .data_entry   (pipe.data_entry),
    .fetch_valid  (fetch.valid),
    .fetch        (fetch.fetch),
    .free         (free),
    .matchable    (matchable),
    .has_data     (has_data),
    .newest       (newest_q),
    .line         (line_q),
    .read_in_ready(read_in_ready),
    .copy_in_ready(copy_in_ready),
    .busy         (busy),
    .findable     (pipe.findable),
    .copies       (copies_q),
    .fb_valid     (fb.valid),
    .fb_source    (fb.source),
    .fb_idx       (fb.idx),
    .fb_last      (fb.last),
    .wb_err_valid (wb_err.valid),
    .stray        (stray),
    .weight       (weight),
    .in_flight    (in_flight),
    .read_wait    (read_wait_q),
    .aw_sent      (aw_sent_q),
    .fb_depth     (fb.depth),
    .fb_weight    (fb.weight)
);
