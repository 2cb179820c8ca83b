// Write-back buffer proof harness

module bw_writeback_fv
  import bw_pkg::*;
#(
    parameter int unsigned NUM_MSHRS = 2,
    parameter int unsigned LINE_BITS = 2,
    parameter int unsigned COUNT_ENTRIES = 0,
    parameter int unsigned RELEASE_ENTRIES = 0
) (
    input logic clk,
    input logic rst_n,
    input count_t [NUM_CORES-1:0] issued,
    input weight_t weight,
    input logic match_valid,
    input logic [LINE_BITS-1:0] match_line,
    input logic advance,
    input logic alloc,
    input logic [LINE_BITS-1:0] alloc_line,
    input logic data_valid,
    input logic [WB_W-1:0] data_entry,
    input line_data_t victim_data,
    input word_mask_t victim_poison,
    input logic fetch_valid,
    input fetch_t fetch_fields,
    input logic [LINE_BITS-1:0] fetch_line,
    input logic awready,
    input logic wready,
    input logic bvalid,
    input logic [WB_W-1:0] bid,
    input logic [AXI_RESP_W-1:0] bresp,
    input logic arready,
    input logic rvalid,
    input logic [MEM_ID_W-1:0] rid,
    input logic [DATA_W-1:0] rdata,
    input logic [AXI_RESP_W-1:0] rresp,
    input logic rlast
);

  bw_wb_if pipe ();
  bw_fetch_if fetch ();
  bw_fb_wr_if fb ();
  bw_axi_mem_if mem ();
  wb_err_t wb_err;
  mem_stray_t stray;
  logic [WB_ENTRIES-1:0] busy;
  depth_t in_flight;

  // Use a few lines only
  assign pipe.match_valid = match_valid;
  assign pipe.match_line = LINE_ADDR_W'(match_line);
  assign pipe.advance = advance;
  assign pipe.alloc = alloc;
  assign pipe.alloc_line = LINE_ADDR_W'(alloc_line);
  assign pipe.data_valid = data_valid;
  assign pipe.data_entry = data_entry;
  assign pipe.data = victim_data;
  assign pipe.poison = victim_poison;
  assign fetch.valid = fetch_valid;
  always_comb begin
    fetch.fetch = fetch_fields;
    fetch.fetch.line = LINE_ADDR_W'(fetch_line);
    fetch.fetch.mshr = MSHR_W'(fetch_fields.mshr[$clog2(NUM_MSHRS)-1:0]);
  end

  // Drive the memory side
  assign mem.awready = awready;
  assign mem.wready = wready;
  assign mem.bvalid = bvalid;
  assign mem.bid = MEM_ID_W'(bid);
  assign mem.bresp = bresp;
  assign mem.arready = arready;
  assign mem.rvalid = rvalid;
  assign mem.rid = rid;
  assign mem.rdata = rdata;
  assign mem.rresp = rresp;
  assign mem.rlast = rlast;

  bw_writeback #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_wb (
      .clk   (clk),
      .rst_n (rst_n),
      .issued   (issued),
      .weight   (weight),
      .pipe     (pipe),
      .fetch    (fetch),
      .fb       (fb),
      .mem      (mem),
      .wb_err   (wb_err),
      .stray    (stray),
      .busy     (busy),
      .in_flight(in_flight)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Shadow stage C and the op that stage D took from it
  logic reset_done_q;
  logic advance_q;
  logic c_valid_q;
  logic [LINE_BITS-1:0] c_line_q;
  logic d_valid_q;
  logic [LINE_BITS-1:0] d_line_q;
  logic d_hit_q;
  logic [WB_W-1:0] d_entry_q;

  always_ff @(posedge clk) begin
    reset_done_q <= rst_n;
    advance_q <= advance;
    c_valid_q <= match_valid;
    c_line_q <= match_line;
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else if (advance) begin
      d_valid_q <= match_valid;
    end
    if (advance) begin
      d_line_q <= match_line;
      d_hit_q <= pipe.match_hit;
      d_entry_q <= pipe.match_entry;
    end
  end

  // Shadow each entry from allocation to the B of its write
  logic [WB_ENTRIES-1:0] owed_q;
  logic [WB_ENTRIES-1:0] filling_q;
  logic [WB_ENTRIES-1:0] aw_open_q;
  logic aw_fire;
  logic [WB_W-1:0] aw_entry;

  assign aw_fire = mem.awvalid && awready;
  assign aw_entry = mem.awid[WB_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
      filling_q <= '0;
      aw_open_q <= '0;
    end else begin
      if (bvalid) begin
        owed_q[bid] <= 1'b0;
        aw_open_q[bid] <= 1'b0;
      end
      if (data_valid) begin
        filling_q[data_entry] <= 1'b0;
      end
      if (aw_fire) begin
        aw_open_q[aw_entry] <= 1'b1;
      end
      if (alloc) begin
        owed_q[pipe.alloc_entry] <= 1'b1;
        filling_q[pipe.alloc_entry] <= 1'b1;
      end
    end
  end

  // Shadow each miss entry from its read order to its second taken beat
  logic [NUM_MSHRS-1:0] read_owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_owed_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
        if (u_wb.read_done && u_wb.r_index == $clog2(NUM_MSHRS)'(m)) begin
          read_owed_q[m] <= 1'b0;
        end
        if (fetch_valid && fetch_fields.src == SRC_MEM &&
            fetch_fields.mshr[$clog2(NUM_MSHRS)-1:0] == $clog2(NUM_MSHRS)'(m)) begin
          read_owed_q[m] <= 1'b1;
        end
      end
    end
  end

  // Environment: stage C empties at reset and holds its op while the pipeline stands, the pipeline
  // allocates what admission reserved, sends each victim once, reads a line for a miss entry only
  // when it owes no read, and copies only from live entries, and memory answers each write once
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (started_q && !advance_q) begin
      assume (match_line == c_line_q);
    end
    if (started_q && !reset_done_q) begin
      assume (!match_valid);
    end else if (started_q && !advance_q) begin
      assume (match_valid == c_valid_q);
    end
    if (alloc) begin
      assume (pipe.free_count != '0);
    end
    if (data_valid) begin
      assume (filling_q[data_entry]);
    end
    if (fetch_valid && fetch_fields.src == SRC_WBUF) begin
      assume (u_wb.matchable[fetch_fields.wb_entry] || u_wb.has_data[fetch_fields.wb_entry]);
      assume (u_wb.copy_in_ready);
    end
    if (fetch_valid && fetch_fields.src == SRC_MEM) begin
      assume (u_wb.read_in_ready);
      assume (!read_owed_q[fetch_fields.mshr[$clog2(NUM_MSHRS)-1:0]]);
    end
    if (bvalid) begin
      assume (aw_open_q[bid]);
    end
  end

  // Properties
  always_comb begin
    if (started_q && rst_n) begin
      if (alloc) begin
        a_alloc_not_owed : assert (!owed_q[pipe.alloc_entry]);
      end
    end
  end

  for (genvar e = 0; e < WB_ENTRIES; e++) begin : g_entry
    always_comb begin
      if (started_q && rst_n) begin
        a_free_not_owed : assert (!(owed_q[e] && u_wb.free[e]));
      end
    end
  end

  // Free a drained entry in the next cycle once no copy and no valid op in C or D needs it, and keep
  // the entry that the op in D matched while that op is in D. The marks of the buffer stand in for
  // these lines, so the proof first shows that the marks of D follow the op there, that D's match is
  // marked and that a line has one newest matchable entry. The pipeline keeps at most
  // RELEASE_ENTRIES entries busy for this proof.
  if (RELEASE_ENTRIES != 0) begin : g_release
    always_comb begin
      if (alloc) begin
        assume (32'(pipe.free_count) > WB_ENTRIES - RELEASE_ENTRIES);
      end
    end

    for (genvar e = 0; e < WB_ENTRIES; e++) begin : g_entry
      logic drained;
      logic copy_ordered;
      logic c_names;
      logic d_names;
      logic release_due_q;
      logic d_keeps_q;

      assign drained = u_wb.has_data[e] && !u_wb.matchable[e];
      assign copy_ordered = fetch_valid && fetch_fields.src == SRC_WBUF &&
          fetch_fields.wb_entry == WB_W'(e);
      assign c_names = match_valid && u_wb.line_q[e] == pipe.match_line;
      assign d_names = d_valid_q && u_wb.line_q[e] == LINE_ADDR_W'(d_line_q);

      always_ff @(posedge clk) begin
        release_due_q <= drained && u_wb.copies_q[e] == '0 && !copy_ordered && !c_names && !d_names;
        d_keeps_q <= d_valid_q && d_hit_q && d_entry_q == WB_W'(e) && !u_wb.free[e];
      end

      always_comb begin
        if (started_q && reset_done_q && rst_n) begin
          if (release_due_q) begin
            a_drained_free : assert (u_wb.free[e]);
          end
          if (d_keeps_q) begin
            a_d_entry_kept : assert (!u_wb.free[e]);
          end
        end
      end

      always_comb begin
        if (started_q && rst_n) begin
          if (u_wb.seen_held_q[e]) begin
            a_marks_in_d : assert (d_valid_q && u_wb.line_q[e] == LINE_ADDR_W'(d_line_q) &&
                                   !u_wb.free[e]);
          end
          if (d_valid_q && d_hit_q && d_entry_q == WB_W'(e)) begin
            a_d_match_marked : assert (u_wb.seen_held_q[e]);
          end
        end
      end
    end

    // Leave this one unlabelled, because the proof front end gives every unrolled copy one name
    always_comb begin
      if (started_q && rst_n) begin
        for (int unsigned e = 0; e < WB_ENTRIES; e++) begin
          for (int unsigned other = e + 1; other < WB_ENTRIES; other++) begin
            assert (!(u_wb.matchable[e] && u_wb.newest_q[e] && u_wb.matchable[other] &&
                      u_wb.newest_q[other] && u_wb.line_q[e] == u_wb.line_q[other]));
          end
        end
      end
    end
  end

  // The in-flight count equals the waiting read and write entries and stays within its bound. The
  // pipeline keeps at most COUNT_ENTRIES write-back entries busy for this proof, which then uses
  // only the lowest entries, because an allocation takes the lowest free one.
  if (COUNT_ENTRIES != 0) begin : g_in_flight
    localparam int unsigned BOUND = NUM_MSHRS + WB_ENTRIES;

    logic [IN_FLIGHT_W:0] waiting;

    assign waiting = (IN_FLIGHT_W + 1)'($countones(u_wb.read_wait_q)) +
        (IN_FLIGHT_W + 1)'($countones(u_wb.aw_sent_q));

    always_comb begin
      if (alloc) begin
        assume (32'(pipe.free_count) > WB_ENTRIES - COUNT_ENTRIES);
      end
      if (started_q && rst_n) begin
        a_in_flight_waiting : assert ((IN_FLIGHT_W + 1)'(in_flight) == waiting);
        a_in_flight_bound : assert (32'(in_flight) <= BOUND);
      end
    end
  end

endmodule
