// Write-back buffer proof harness

module bw_writeback_fv
  import bw_pkg::*;
#(
    parameter int unsigned NUM_MSHRS = 2,
    parameter int unsigned LINE_BITS = 2,
    parameter int unsigned COUNT_ENTRIES = 0
) (
    input logic clk,
    input logic rst_n,
    input count_t [NUM_CORES-1:0] issued,
    input weight_t weight,
    input logic [LINE_BITS-1:0] match_line,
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
  assign pipe.match_line = LINE_ADDR_W'(match_line);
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

  // Environment: the pipeline allocates what admission reserved, sends each victim once, reads a
  // line for a miss entry only when it owes no read, and copies only from live entries, and memory
  // answers each write once
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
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
