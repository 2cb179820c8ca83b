// Cost learning unit

module bw_cost #(
    parameter int unsigned NUM_PARTS = 16,
    parameter int unsigned HIST_ENTRIES = 16384
) (
    input logic clk,
    input logic rst_n,
    input bw_pkg::cfg_t cfg,
    bw_classify_if.cost_unit cls,
    output logic init_done,
    output logic cs_on,
    output bw_pkg::count_t thresh,
    output logic high_cost_fill,
    output logic [bw_pkg::PART_W-1:0] high_cost_part
);

  import bw_pkg::*;

  localparam int unsigned INDEX_W = $clog2(HIST_ENTRIES);
  localparam int unsigned LANE_W = $clog2(HIST_LANES);
  localparam int unsigned HIST_WORDS = HIST_ENTRIES / HIST_LANES;
  localparam int unsigned WORD_ADDR_W = INDEX_W - LANE_W;
  localparam int unsigned HIST_WORD_W = HIST_LANES * COST_W;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [WORD_ADDR_W-1:0] LAST_WORD = WORD_ADDR_W'(HIST_WORDS - 1);
  localparam cost_t COUNTER_RESET = 2'd1;
  localparam cost_t COUNTER_MAX = 2'd3;
  localparam cost_t COST_OFF = 2'd1;
  localparam logic [HIST_WORD_W-1:0] RESET_WORD = {HIST_LANES{COUNTER_RESET}};

  if (HIST_ENTRIES < 2 * HIST_LANES || (1 << INDEX_W) != HIST_ENTRIES || INDEX_W > 16)
  begin : g_bad_entries
    $error("bw_cost: HIST_ENTRIES must be a power of two from 64 to 65536");
  end

  // Hold each lookup's history word as every earlier commit left it
  typedef struct packed {
    logic valid;
    logic pending;
    logic [WORD_ADDR_W-1:0] word_addr;
    logic [LANE_W-1:0] lane;
    logic [HIST_WORD_W-1:0] word;
  } entry_t;

  entry_t [QUEUE_DEPTH-1:0] queue_q;
  logic [QUEUE_COUNT_W-1:0] queue_count_q;

  // Leave the line to the checker
  logic unused_line;
  assign unused_line = ^cls.commit.line;

  // Walk the table after reset
  logic walk_done_q;
  logic [WORD_ADDR_W-1:0] walk_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_done_q <= 1'b0;
      walk_addr_q <= '0;
    end else if (!walk_done_q) begin
      walk_addr_q <= walk_addr_q + 1'b1;
      if (walk_addr_q == LAST_WORD) begin
        walk_done_q <= 1'b1;
      end
    end
  end

  assign init_done = walk_done_q;

  // Register each lookup and read its word while the fill is in T. The lookup comes from the fill
  // pick of stage A, behind the registered read beat and the fill-ready queue, and the fill commits
  // in D two cycles later, so the word is still resolved in time.
  logic lookup_valid_q;
  line_addr_t lookup_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= cls.lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    lookup_line_q <= cls.lookup_line;
  end

  // Index the history table
  logic [INDEX_W-1:0] lookup_index;
  logic [WORD_ADDR_W-1:0] lookup_word_addr;

  assign lookup_index = INDEX_W'(hist_index(lookup_line_q, INDEX_W));
  assign lookup_word_addr = lookup_index[INDEX_W-1:LANE_W];

  // Read at lookup, write one cycle after the commit
  logic rd_en;
  logic [HIST_WORD_W-1:0] rd_data;
  logic wr_en;
  logic [WORD_ADDR_W-1:0] wr_addr;
  logic [HIST_WORD_W-1:0] wr_data;
  logic write_valid_q;
  logic [WORD_ADDR_W-1:0] write_addr_q;
  logic [HIST_WORD_W-1:0] write_word_q;

  assign rd_en   = lookup_valid_q;
  assign wr_en   = !walk_done_q || write_valid_q;
  assign wr_addr = walk_done_q ? write_addr_q : walk_addr_q;
  assign wr_data = walk_done_q ? write_word_q : RESET_WORD;

  bw_ram_1r1w #(
      .DEPTH (HIST_WORDS),
      .WIDTH (HIST_WORD_W),
      .GROUPS(1)
  ) u_history (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(lookup_word_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_mask(1'b1),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // Classify the head fill
  logic [WORD_ADDR_W-1:0] head_word_addr;
  logic [LANE_W-1:0] head_lane;
  logic [HIST_WORD_W-1:0] head_word;
  count_t delta;
  logic below_threshold;
  logic update;
  logic class_high;
  cost_t head_counter;
  cost_t new_counter;
  logic [HIST_WORD_W-1:0] new_word;
  count_t threshold_base;
  logic fill_cs_on;

  assign head_word_addr = queue_q[0].word_addr;
  assign head_lane = queue_q[0].lane;
  assign head_word = queue_q[0].word;
  assign head_counter = head_word[head_lane*COST_W+:COST_W];
  assign delta = cls.commit.now - cls.commit.snapshot;

  // Compare the weighted delta against the clamped threshold without building it first (lo <= hi).
  // The issued sum still takes the raw delta.
  count_t weighted;

  assign weighted = cls.commit.weighted;
  assign below_threshold = weighted < cfg.thresh_lo ||
      (weighted < threshold_base && weighted < cfg.thresh_hi);

  assign update = cls.commit_valid && (cls.commit.kind == FK_TRAIN || cls.commit.kind == FK_IO);
  assign class_high = cls.commit.kind == FK_IO ? cfg.io_high : below_threshold;

  always_comb begin
    new_counter = head_counter;
    if (update) begin
      if (class_high) begin
        new_counter = head_counter == COUNTER_MAX ? COUNTER_MAX : head_counter + 1'b1;
      end else begin
        new_counter = head_counter == '0 ? '0 : head_counter - 1'b1;
      end
    end
    new_word = head_word;
    new_word[head_lane*COST_W+:COST_W] = new_counter;
  end

  // Track the period, threshold and on/off state of each controller
  bw_cost_period #(
      .NUM_PARTS(NUM_PARTS)
  ) u_period (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .fill_scope    (cfg.thresh_scope),
      .fill_part     (cls.commit.part),
      .train_valid   (cls.commit_valid && cls.commit.kind == FK_TRAIN),
      .train_high    (below_threshold),
      .train_delta   (delta),
      .threshold_base(threshold_base),
      .fill_cs_on    (fill_cs_on),
      .thresh        (thresh),
      .cs_on         (cs_on)
  );

  // Update the lookup queue
  logic pop;
  logic push;
  logic [QUEUE_COUNT_W-1:0] push_slot;
  entry_t [QUEUE_DEPTH-1:0] queue_shifted;
  entry_t [QUEUE_DEPTH-1:0] queue_next;

  assign pop = cls.commit_valid;
  assign push = lookup_valid_q;
  assign push_slot = queue_count_q - QUEUE_COUNT_W'(pop);
  assign queue_shifted = pop ? {entry_t'('0), queue_q[QUEUE_DEPTH-1:1]} : queue_q;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      queue_next[i] = queue_shifted[i];

      // Forward the commit to younger lookups of the same word
      if (update && queue_next[i].valid && queue_next[i].word_addr == head_word_addr) begin
        queue_next[i].word = new_word;
        queue_next[i].pending = 1'b0;
      end else if (queue_next[i].pending) begin
        queue_next[i].word = rd_data;
        queue_next[i].pending = 1'b0;
      end

      // Enter the new lookup, resolved now when a write to its word is in flight
      if (push && QUEUE_COUNT_W'(i) == push_slot) begin
        queue_next[i].valid = 1'b1;
        queue_next[i].word_addr = lookup_word_addr;
        queue_next[i].lane = lookup_index[LANE_W-1:0];
        queue_next[i].pending = 1'b0;
        if (update && lookup_word_addr == head_word_addr) begin
          queue_next[i].word = new_word;
        end else if (write_valid_q && lookup_word_addr == write_addr_q) begin
          queue_next[i].word = write_word_q;
        end else begin
          queue_next[i].word = '0;
          queue_next[i].pending = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_q <= '0;
      queue_count_q <= '0;
    end else begin
      queue_q <= queue_next;
      queue_count_q <= queue_count_q + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop);
    end
  end

  // Write the updated word one cycle after the commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_addr_q  <= '0;
      write_word_q  <= '0;
    end else begin
      write_valid_q <= update;
      if (update) begin
        write_addr_q <= head_word_addr;
        write_word_q <= new_word;
      end
    end
  end

  // Register the fill cost and the high-cost event
  cost_t cost_q;
  logic high_cost_fill_q;
  logic [PART_W-1:0] high_cost_part_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cost_q <= COST_OFF;
      high_cost_fill_q <= 1'b0;
      high_cost_part_q <= '0;
    end else begin
      if (cls.commit_valid) begin
        // Take the stash cost also while CS is off
        if (cls.commit.stash) begin
          cost_q <= cls.commit.stash_cost;
        end else begin
          cost_q <= fill_cs_on ? new_counter : COST_OFF;
        end
      end
      high_cost_fill_q <= update && class_high;
      if (update && class_high) begin
        high_cost_part_q <= cls.commit.part;
      end
    end
  end

  assign cls.cost = cost_q;
  assign high_cost_fill = high_cost_fill_q;
  assign high_cost_part = high_cost_part_q;

endmodule
