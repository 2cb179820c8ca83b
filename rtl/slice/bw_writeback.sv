// Write-back buffer and memory master

module bw_writeback #(
    parameter int unsigned NUM_MSHRS = 48
) (
    input logic clk,
    input logic rst_n,
    input bw_pkg::count_t [bw_pkg::NUM_CORES-1:0] issued,
    input bw_pkg::weight_t weight,
    bw_wb_if.wbuf pipe,
    bw_fetch_if.dst fetch,
    bw_fb_wr_if.src fb,
    bw_axi_mem_if.master mem,
    output bw_pkg::wb_err_t wb_err,
    output bw_pkg::mem_stray_t stray,
    output logic [bw_pkg::WB_ENTRIES-1:0] busy,
    output bw_pkg::depth_t in_flight
);

  import bw_pkg::*;

  localparam int unsigned ENTRIES = WB_ENTRIES;
  localparam int unsigned MSHR_INDEX_W = $clog2(NUM_MSHRS);
  localparam int unsigned COPY_COUNT_W = $clog2(NUM_MSHRS + 1);
  localparam int unsigned HALF_BYTES = LINE_BYTES / BEATS;
  localparam int unsigned HALF_WORDS = WORDS / BEATS;
  localparam logic [AXI_LEN_W-1:0] LINE_LEN = AXI_LEN_W'(BEATS - 1);
  localparam logic [AXI_SIZE_W-1:0] BEAT_SIZE = AXI_SIZE_W'($clog2(DATA_W / 8));
  localparam int unsigned COPY_PATIENCE = 8;
  localparam int unsigned COPY_WAIT_W = $clog2(COPY_PATIENCE + 1);

  if (NUM_MSHRS < 2 || NUM_MSHRS > MAX_MSHRS) begin : g_bad_mshrs
    $error("bw_writeback: NUM_MSHRS out of range");
  end
  if (BEATS != 2) begin : g_bad_beats
    $error("bw_writeback: a line must be two data beats");
  end

  typedef enum logic [2:0] {
    ENTRY_FREE,
    ENTRY_FILLING,
    ENTRY_QUEUED,
    ENTRY_WRITING,
    ENTRY_DRAINING
  } entry_state_e;

  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    line_addr_t line;
  } read_order_t;

  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    logic [WB_W-1:0]   entry;
  } copy_order_t;

  // Entry state
  entry_state_e [ENTRIES-1:0] state_q;
  line_addr_t line_q[ENTRIES];
  line_data_t data_q[ENTRIES];
  word_mask_t poison_q[ENTRIES];
  logic [ENTRIES-1:0] newest_q;
  logic [ENTRIES-1:0] wait_q;
  logic [WB_W-1:0] wait_entry_q[ENTRIES];
  logic [COPY_COUNT_W-1:0] copies_q[ENTRIES];
  logic [ENTRIES-1:0] seen_last_q;
  logic [ENTRIES-1:0] seen_held_q;

  logic [ENTRIES-1:0] free;
  logic [ENTRIES-1:0] matchable;
  logic [ENTRIES-1:0] has_data;
  logic [ENTRIES-1:0] same_as_match;
  logic [ENTRIES-1:0] seen_now;
  logic [ENTRIES-1:0] newest_hits;
  logic [ENTRIES-1:0] same_as_alloc;
  logic [ENTRIES-1:0] release_entry;
  logic [WB_W-1:0] free_pick;
  logic [WB_W-1:0] match_pick;
  logic [WB_W-1:0] older_pick;
  logic alloc_for_match;

  // Note an eviction of the line in C, which D may pick up in its recheck
  assign alloc_for_match = pipe.alloc && pipe.alloc_line == pipe.match_line;

  // Classify entries by state
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      free[entry] = state_q[entry] == ENTRY_FREE;
      matchable[entry] = state_q[entry] == ENTRY_FILLING || state_q[entry] == ENTRY_QUEUED ||
          state_q[entry] == ENTRY_WRITING;
      has_data[entry] = state_q[entry] == ENTRY_QUEUED || state_q[entry] == ENTRY_WRITING ||
          state_q[entry] == ENTRY_DRAINING;
    end
  end

  // Offer the lowest free entry
  always_comb begin
    free_pick = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (free[entry]) begin
        free_pick = WB_W'(entry);
      end
    end
  end

  // Compare lines with C and with this cycle's allocation
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      same_as_match[entry] = line_q[entry] == pipe.match_line;
      newest_hits[entry] = matchable[entry] && newest_q[entry] && same_as_match[entry];
      seen_now[entry] = pipe.match_valid && (newest_hits[entry] ||
          (seen_last_q[entry] && same_as_match[entry]) ||
          (alloc_for_match && free_pick == WB_W'(entry)));
      same_as_alloc[entry] = matchable[entry] && newest_q[entry] &&
          line_q[entry] == pipe.alloc_line;
    end
  end

  // Encode the single newest matches
  always_comb begin
    match_pick = '0;
    older_pick = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      match_pick |= newest_hits[entry] ? WB_W'(entry) : '0;
      older_pick |= same_as_alloc[entry] ? WB_W'(entry) : '0;
    end
  end

  // Show the maintenance engine which entries still wait for their B
  assign busy = matchable;

  assign pipe.free_count  = (WB_W + 1)'($countones(free));
  assign pipe.alloc_entry = free_pick;
  assign pipe.match_hit   = |newest_hits;
  assign pipe.match_entry = match_pick;

  // Memory side events of this cycle
  logic b_fire;
  logic [WB_W-1:0] b_entry;
  logic b_error;
  logic aw_load;
  logic [WB_W-1:0] aw_pick;
  logic copy_go;
  copy_order_t copy_head;
  logic fetch_copy;
  logic fetch_read;
  logic copy_starved;

  assign b_entry = mem.bid[WB_W-1:0];
  assign b_error = mem.bresp != RESP_OKAY;
  assign fetch_read = fetch.valid && fetch.fetch.src == SRC_MEM;
  assign fetch_copy = fetch.valid && fetch.fetch.src == SRC_WBUF;

  // Take a B only for an entry whose AW and last W beat have both been accepted. An entry freed by
  // an early B could be reused while it still sits in the write order queue.
  logic [ENTRIES-1:0] aw_sent_q;
  logic [ENTRIES-1:0] w_sent_q;
  logic [WB_W-1:0] w_entry_q;
  logic aw_fire;
  logic w_last_fire;

  assign aw_fire = mem.awvalid && mem.awready;
  assign w_last_fire = mem.wvalid && mem.wready && mem.wlast;
  assign b_fire = mem.bvalid && mem.bid < MEM_ID_W'(ENTRIES) &&
      state_q[b_entry] == ENTRY_WRITING && aw_sent_q[b_entry] && w_sent_q[b_entry];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_sent_q <= '0;
      w_sent_q  <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (b_fire && b_entry == WB_W'(entry)) begin
          aw_sent_q[entry] <= 1'b0;
          w_sent_q[entry]  <= 1'b0;
        end
        if (aw_fire && mem.awid == MEM_ID_W'(entry)) begin
          aw_sent_q[entry] <= 1'b1;
        end
        if (w_last_fire && w_entry_q == WB_W'(entry)) begin
          w_sent_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Keep an entry findable for one cycle after its B. A miss held in D by stage O can commit after
  // that, and must then read memory.
  logic [ENTRIES-1:0] b_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_last_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        b_last_q[entry] <= b_fire && b_entry == WB_W'(entry);
      end
    end
  end

  assign pipe.findable = matchable | b_last_q;

  // An entry past its B stays until its copies are read and no op in C or D can still name it.
  // The op in C marks a hit, or an eviction of its line, and keeps the mark while it is held. The
  // op in D keeps the marks it took from C. Bubbles mark nothing, so an idle slice frees every
  // drained entry.
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      release_entry[entry] = state_q[entry] == ENTRY_DRAINING && !seen_now[entry] &&
          !seen_held_q[entry] && !(fetch_copy && fetch.fetch.wb_entry == WB_W'(entry)) &&
          (copies_q[entry] == '0 ||
           (copies_q[entry] == COPY_COUNT_W'(1) && copy_go && copy_head.entry == WB_W'(entry)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_last_q <= '0;
      seen_held_q <= '0;
    end else begin
      seen_last_q <= seen_now;
      if (pipe.advance) begin
        seen_held_q <= seen_now;
      end
    end
  end

  // Entry state machines
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    logic allocated;
    logic filled;
    logic issued_now;
    logic answered;

    assign allocated = pipe.alloc && free_pick == WB_W'(entry);
    assign filled = pipe.data_valid && pipe.data_entry == WB_W'(entry);
    assign issued_now = aw_load && aw_pick == WB_W'(entry);
    assign answered = b_fire && b_entry == WB_W'(entry);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q[entry] <= ENTRY_FREE;
      end else begin
        unique case (state_q[entry])
          ENTRY_FREE: begin
            if (allocated) begin
              state_q[entry] <= ENTRY_FILLING;
            end
          end
          ENTRY_FILLING: begin
            if (filled) begin
              state_q[entry] <= ENTRY_QUEUED;
            end
          end
          ENTRY_QUEUED: begin
            if (issued_now) begin
              state_q[entry] <= ENTRY_WRITING;
            end
          end
          ENTRY_WRITING: begin
            if (answered) begin
              state_q[entry] <= ENTRY_DRAINING;
            end
          end
          ENTRY_DRAINING: begin
            if (release_entry[entry]) begin
              state_q[entry] <= ENTRY_FREE;
            end
          end
          default: state_q[entry] <= ENTRY_FREE;
        endcase
      end
    end

    // Order against an older entry of the same line
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        newest_q[entry] <= 1'b0;
        wait_q[entry] <= 1'b0;
        wait_entry_q[entry] <= '0;
      end else if (allocated) begin
        newest_q[entry] <= 1'b1;
        wait_q[entry] <= |same_as_alloc && !(b_fire && b_entry == older_pick);
        wait_entry_q[entry] <= older_pick;
      end else begin
        if (pipe.alloc && same_as_alloc[entry]) begin
          newest_q[entry] <= 1'b0;
        end
        if (b_fire && b_entry == wait_entry_q[entry]) begin
          wait_q[entry] <= 1'b0;
        end
      end
    end

    // Count copies still to be read out of the entry
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        copies_q[entry] <= '0;
      end else begin
        copies_q[entry] <= copies_q[entry] +
            COPY_COUNT_W'(fetch_copy && fetch.fetch.wb_entry == WB_W'(entry)) -
            COPY_COUNT_W'(copy_go && copy_head.entry == WB_W'(entry));
      end
    end

    // Line, data and poison
    always_ff @(posedge clk) begin
      if (allocated) begin
        line_q[entry] <= pipe.alloc_line;
      end
      if (filled) begin
        data_q[entry]   <= pipe.data;
        poison_q[entry] <= pipe.poison;
      end
    end
  end

  // Requester of each MSHR, for the issued count at its last beat. Copies train nothing, so they
  // carry no count.
  logic [REQ_W-1:0] requester_q[NUM_MSHRS];

  always_ff @(posedge clk) begin
    if (fetch_read) begin
      requester_q[fetch.fetch.mshr[MSHR_INDEX_W-1:0]] <= fetch.fetch.requester;
    end
  end

  // Read orders, falling through to the AR register
  read_order_t read_head;
  logic read_valid;
  logic ar_load;
  logic read_in_ready;
  logic [$clog2(NUM_MSHRS+1)-1:0] read_count;
  logic arvalid_q;
  logic [MEM_ID_W-1:0] arid_q;
  line_addr_t arline_q;

  bw_fifo #(
      .WIDTH($bits(read_order_t)),
      .DEPTH(NUM_MSHRS),
      .FALL_THROUGH(1'b1)
  ) u_read_orders (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_read),
      .in_ready (read_in_ready),
      .in_data  ({fetch.fetch.mshr, fetch.fetch.line}),
      .out_valid(read_valid),
      .out_ready(ar_load),
      .out_data (read_head),
      .count    (read_count)
  );

  assign ar_load = read_valid && (!arvalid_q || mem.arready) && !copy_starved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
    end else if (ar_load) begin
      arvalid_q <= 1'b1;
    end else if (mem.arready) begin
      arvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      arid_q   <= MEM_ID_W'(read_head.mshr);
      arline_q <= read_head.line;
    end
  end

  assign mem.arvalid = arvalid_q;
  assign mem.arid = arid_q;
  assign mem.araddr = {arline_q, OFFSET_W'(0)};
  assign mem.arlen = LINE_LEN;
  assign mem.arsize = BEAT_SIZE;
  assign mem.arburst = BURST_INCR;

  // Write address: one queued entry per cycle, round robin
  logic [ENTRIES-1:0] aw_request;
  logic [ENTRIES-1:0] aw_grant;
  logic awvalid_q;
  logic [WB_W-1:0] awid_q;
  line_addr_t awline_q;
  logic write_in_ready;

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      aw_request[entry] = state_q[entry] == ENTRY_QUEUED && !wait_q[entry];
    end
  end

  bw_rr_arb #(
      .N(ENTRIES)
  ) u_aw_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (aw_request),
      .take     (aw_load),
      .grant    (aw_grant),
      .grant_idx(aw_pick)
  );

  assign aw_load = |aw_grant && (!awvalid_q || mem.awready) && write_in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
    end else if (aw_load) begin
      awvalid_q <= 1'b1;
    end else if (mem.awready) begin
      awvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      awid_q   <= aw_pick;
      awline_q <= line_q[aw_pick];
    end
  end

  assign mem.awvalid = awvalid_q;
  assign mem.awid = MEM_ID_W'(awid_q);
  assign mem.awaddr = {awline_q, OFFSET_W'(0)};
  assign mem.awlen = LINE_LEN;
  assign mem.awsize = BEAT_SIZE;
  assign mem.awburst = BURST_INCR;

  // Write data in AW order, poisoned words with their strobes low
  logic [WB_W-1:0] write_head;
  logic write_valid;
  logic w_load;
  logic [$clog2(ENTRIES+1)-1:0] write_count;
  logic wvalid_q;
  logic [DATA_W-1:0] wdata_q;
  logic [STRB_W-1:0] wstrb_q;
  logic wlast_q;
  logic upper_beat_q;
  logic [HALF_WORDS-1:0] beat_poison;

  bw_fifo #(
      .WIDTH(WB_W),
      .DEPTH(ENTRIES),
      .FALL_THROUGH(1'b0)
  ) u_write_orders (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_load),
      .in_ready (write_in_ready),
      .in_data  (aw_pick),
      .out_valid(write_valid),
      .out_ready(w_load && upper_beat_q),
      .out_data (write_head),
      .count    (write_count)
  );

  assign w_load = write_valid && (!wvalid_q || mem.wready);
  assign beat_poison = poison_q[write_head][upper_beat_q*HALF_WORDS+:HALF_WORDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wvalid_q <= 1'b0;
      wlast_q <= 1'b0;
      upper_beat_q <= 1'b0;
    end else if (w_load) begin
      wvalid_q <= 1'b1;
      wlast_q <= upper_beat_q;
      upper_beat_q <= !upper_beat_q;
    end else if (mem.wready) begin
      wvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_entry_q <= write_head;
      wdata_q <= data_q[write_head][upper_beat_q*DATA_W+:DATA_W];
      for (int unsigned word = 0; word < HALF_WORDS; word++) begin
        wstrb_q[word*WORD_BYTES+:WORD_BYTES] <= {WORD_BYTES{!beat_poison[word]}};
      end
    end
  end

  assign mem.wvalid = wvalid_q;
  assign mem.wdata  = wdata_q;
  assign mem.wstrb  = wstrb_q;
  assign mem.wlast  = wlast_q;

  // Write responses, logged when poisoned or refused
  assign mem.bready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_err <= '0;
    end else begin
      wb_err.valid <= b_fire && (b_error || |poison_q[b_entry]);
      wb_err.poison <= |poison_q[b_entry];
      wb_err.resp_err <= b_error;
      wb_err.line <= line_q[b_entry];
    end
  end

  // Register read beats before the fill buffers, so that no path runs from the memory port into
  // the fill-ready queue and stage A.
  logic r_valid_q;
  logic [MSHR_W-1:0] r_mshr_q;
  logic [DATA_W-1:0] r_data_q;
  logic r_error_q;
  logic r_upper_q;
  count_t r_now_q;
  depth_t r_depth_q;
  weight_t r_weight_q;
  logic [NUM_MSHRS-1:0] read_wait_q;
  logic [NUM_MSHRS-1:0] upper_next_q;
  logic [MSHR_INDEX_W-1:0] r_index;
  logic [MSHR_INDEX_W-1:0] ar_index;
  logic r_known;
  logic r_take;
  logic r_upper;
  logic ar_fire;

  assign mem.rready = rst_n;
  assign r_index = mem.rid[MSHR_INDEX_W-1:0];
  assign ar_index = arid_q[MSHR_INDEX_W-1:0];
  assign ar_fire = arvalid_q && mem.arready;

  // Count requests in flight with the conditions that open and close the waiting windows, so that a
  // dropped response never changes the count
  depth_t in_flight_q;
  depth_t depth_q[NUM_MSHRS];
  logic read_done;

  assign read_done = r_take && r_upper;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + depth_t'(ar_fire) + depth_t'(aw_fire) - depth_t'(read_done) -
          depth_t'(b_fire);
    end
  end

  assign in_flight = in_flight_q;

  // Record the depth of each read at its AR handshake
  always_ff @(posedge clk) begin
    if (ar_fire) begin
      depth_q[ar_index] <= in_flight_q;
    end
  end

  // Count the two beats of each read from its AR handshake, without rlast. A beat that no read
  // waits for, such as a third one, is dropped before the fill buffers.
  assign r_known = 32'(mem.rid) < NUM_MSHRS;
  assign r_take = mem.rvalid && r_known &&
      (32'(r_index) < NUM_MSHRS ? read_wait_q[r_index] : 1'b0);
  assign r_upper = 32'(r_index) < NUM_MSHRS ? upper_next_q[r_index] : 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      read_wait_q <= '0;
      upper_next_q <= '0;
    end else begin
      r_valid_q <= r_take;
      for (int unsigned mshr = 0; mshr < NUM_MSHRS; mshr++) begin
        if (r_take && r_index == MSHR_INDEX_W'(mshr)) begin
          read_wait_q[mshr]  <= !r_upper;
          upper_next_q[mshr] <= !r_upper;
        end
        if (ar_fire && ar_index == MSHR_INDEX_W'(mshr)) begin
          read_wait_q[mshr]  <= 1'b1;
          upper_next_q[mshr] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_mshr_q  <= MSHR_W'(mem.rid);
      r_data_q  <= mem.rdata;
      r_error_q <= mem.rresp != RESP_OKAY;
      r_upper_q <= r_upper;
      r_now_q   <= 32'(r_index) < NUM_MSHRS ? issued[requester_q[r_index]] : '0;
      r_depth_q <= 32'(r_index) < NUM_MSHRS ? depth_q[r_index] : '0;
      r_weight_q <= weight;
    end
  end

  // Report dropped beats and Bs in the cycle after their handshake
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stray <= '0;
    end else begin
      stray.r_valid <= mem.rvalid && !r_take;
      stray.r_id <= mem.rid;
      stray.b_valid <= mem.bvalid && !b_fire;
      stray.b_id <= mem.bid;
    end
  end

  // Copies wait for victim data and for a cycle without a read beat
  logic copy_valid;
  logic copy_in_ready;
  logic [$clog2(NUM_MSHRS+1)-1:0] copy_count;

  bw_fifo #(
      .WIDTH($bits(copy_order_t)),
      .DEPTH(NUM_MSHRS),
      .FALL_THROUGH(1'b0)
  ) u_copy_orders (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_copy),
      .in_ready (copy_in_ready),
      .in_data  ({fetch.fetch.mshr, fetch.fetch.wb_entry}),
      .out_valid(copy_valid),
      .out_ready(copy_go),
      .out_data (copy_head),
      .count    (copy_count)
  );

  assign copy_go = copy_valid && has_data[copy_head.entry] && !r_valid_q;

  // Hold back new reads once a copy has lost the port for a while. Read beats cannot wait, so
  // only a drained read channel can leave the copy a free cycle.
  logic [COPY_WAIT_W-1:0] copy_wait_q;

  assign copy_starved = copy_wait_q == COPY_WAIT_W'(COPY_PATIENCE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_wait_q <= '0;
    end else if (!(copy_valid && has_data[copy_head.entry] && r_valid_q)) begin
      copy_wait_q <= '0;
    end else if (!copy_starved) begin
      copy_wait_q <= copy_wait_q + 1'b1;
    end
  end

  // Fill buffer port
  always_comb begin
    fb.valid = r_valid_q || copy_go;
    if (r_valid_q) begin
      fb.idx = r_mshr_q;
      fb.source = SRC_MEM;
      fb.mask = r_upper_q ? {{HALF_BYTES{1'b1}}, {HALF_BYTES{1'b0}}} :
          {{HALF_BYTES{1'b0}}, {HALF_BYTES{1'b1}}};
      fb.data = {r_data_q, r_data_q};
      fb.poison = !r_error_q ? '0 : r_upper_q ? {{HALF_WORDS{1'b1}}, {HALF_WORDS{1'b0}}} :
          {{HALF_WORDS{1'b0}}, {HALF_WORDS{1'b1}}};
      fb.last = r_upper_q;
      fb.now = r_now_q;
      fb.depth = r_depth_q;
      fb.weight = r_weight_q;
      fb.err = r_error_q;
    end else begin
      fb.idx = copy_head.mshr;
      fb.source = SRC_WBUF;
      fb.mask = '1;
      fb.data = data_q[copy_head.entry];
      fb.poison = poison_q[copy_head.entry];
      fb.last = 1'b1;
      fb.now = '0;
      fb.depth = '0;
      fb.weight = '0;
      fb.err = 1'b0;
    end
  end

  // The order queues cannot overflow, because every MSHR has at most one fetch. Their ready
  // outputs are left to the checker.
  logic unused_signals;

  assign unused_signals = ^{
      mem.rlast,
      read_in_ready,
      read_count,
      write_count,
      copy_in_ready,
      copy_count
    };

endmodule
