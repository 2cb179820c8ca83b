// Per-partition event counters

module bw_regs_counters
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned NUM_PARTS  = 16
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  slice_evt_t [NUM_SLICES-1:0] slice_evt,
    input  logic                        read_sample,
    input  logic                        read_stash,
    input  logic       [    PART_W-1:0] read_part,
    input  logic       [           2:0] read_word,
    output logic       [          31:0] read_data,
    output logic                        read_mapped
);

  localparam int unsigned KINDS = 4;
  localparam int unsigned KIND_HIT = 0;
  localparam int unsigned KIND_MISS = 1;
  localparam int unsigned KIND_FILL = 2;
  localparam int unsigned KIND_STASH = 3;
  localparam int unsigned LO_W = 32;
  localparam int unsigned HI_W = 16;
  localparam int unsigned INC_W = $clog2(NUM_SLICES + 1);
  localparam int unsigned OCC_INC_W = $clog2(NUM_SLICES * (MAX_WAYS + 2) + 1);
  localparam int unsigned DELTA_W = OCC_INC_W + 1;
  localparam int unsigned OCC_W = 32;
  localparam logic [2:0] WORD_OCCUPANCY = 3'd6;
  localparam logic [2:0] WORD_UNMAPPED = 3'd7;

  typedef logic [INC_W-1:0] increment_t;
  typedef logic [OCC_INC_W-1:0] occ_increment_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  // Register slice events at the block edge
  slice_evt_t [NUM_SLICES-1:0] evt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else begin
      evt_q <= slice_evt;
    end
  end

  // Count events per partition one stage later
  increment_t [NUM_PARTS-1:0][KINDS-1:0] increment_q;
  delta_t [NUM_PARTS-1:0] occupancy_delta_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      increment_q <= '0;
      occupancy_delta_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PARTS; p++) begin
        increment_t hits;
        increment_t misses;
        increment_t fills;
        increment_t stashes;
        occ_increment_t added;
        occ_increment_t removed;
        hits = '0;
        misses = '0;
        fills = '0;
        stashes = '0;
        added = '0;
        removed = '0;
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          hits += increment_t'(evt_q[s].hit && evt_q[s].access_part == PART_W'(p));
          misses += increment_t'(evt_q[s].miss && evt_q[s].access_part == PART_W'(p));
          fills += increment_t'(evt_q[s].high_cost_fill && evt_q[s].fill_part == PART_W'(p));
          stashes += increment_t'(evt_q[s].stash_alloc && evt_q[s].access_part == PART_W'(p));
          added += occ_increment_t'(evt_q[s].occ_inc && evt_q[s].occ_inc_part == PART_W'(p));
          removed += evt_q[s].occ_dec_part == PART_W'(p) ? occ_increment_t'(evt_q[s].occ_dec_count) : '0;
          removed += occ_increment_t'(evt_q[s].occ_drop && evt_q[s].occ_drop_part == PART_W'(p));
        end
        increment_q[p][KIND_HIT] <= hits;
        increment_q[p][KIND_MISS] <= misses;
        increment_q[p][KIND_FILL] <= fills;
        increment_q[p][KIND_STASH] <= stashes;
        occupancy_delta_q[p] <= delta_t'({1'b0, added}) - delta_t'({1'b0, removed});
      end
    end
  end

  // Add into split counters, the carry crossing halves through a register
  logic [NUM_PARTS-1:0][KINDS-1:0][LO_W-1:0] count_lo_q;
  logic [NUM_PARTS-1:0][KINDS-1:0][HI_W-1:0] count_hi_q;
  logic [NUM_PARTS-1:0][KINDS-1:0] carry_q;
  logic [NUM_PARTS-1:0][OCC_W-1:0] occupancy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_lo_q  <= '0;
      count_hi_q  <= '0;
      carry_q     <= '0;
      occupancy_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PARTS; p++) begin
        for (int unsigned k = 0; k < KINDS; k++) begin
          {carry_q[p][k], count_lo_q[p][k]} <= (LO_W + 1)'(count_lo_q[p][k]) +
              (LO_W + 1)'(increment_q[p][k]);
          count_hi_q[p][k] <= count_hi_q[p][k] + HI_W'(carry_q[p][k]);
        end
        occupancy_q[p] <= occupancy_q[p] + OCC_W'(occupancy_delta_q[p]);
      end
    end
  end

  // Select the addressed counter
  logic [NUM_PARTS-1:0][KINDS-1:0][HI_W-1:0] latch_q;
  logic [1:0] read_kind;
  logic read_low;
  logic read_counter;
  logic [LO_W-1:0] selected_lo;
  logic [HI_W-1:0] selected_latch;
  logic [OCC_W-1:0] selected_occupancy;

  // Stash counters lie in an array of their own, two words each
  assign read_kind = read_stash ? 2'(KIND_STASH) : read_word[2:1];
  assign read_low = !read_word[0];
  assign read_mapped = read_stash || read_word != WORD_UNMAPPED;

  always_comb begin
    read_counter = 1'b0;
    selected_lo = '0;
    selected_latch = '0;
    selected_occupancy = '0;
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      if (read_part == PART_W'(p)) begin
        selected_occupancy = occupancy_q[p];
        for (int unsigned k = 0; k < KINDS; k++) begin
          if (read_kind == 2'(k)) begin
            read_counter = 1'b1;
            selected_lo = count_lo_q[p][k];
            selected_latch = latch_q[p][k];
          end
        end
      end
    end
  end

  // Latch the high half a cycle after the low half is read, from the registered address. The high
  // half then already holds the carry of the read cycle, so no add is needed.
  logic latch_take_q;
  logic [PART_W-1:0] latch_part_q;
  logic [1:0] latch_kind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latch_take_q <= 1'b0;
    end else begin
      latch_take_q <= read_sample && read_low && read_counter;
    end
  end

  always_ff @(posedge clk) begin
    if (read_sample && read_low) begin
      latch_part_q <= read_part;
      latch_kind_q <= read_kind;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latch_q <= '0;
    end else if (latch_take_q) begin
      for (int unsigned p = 0; p < NUM_PARTS; p++) begin
        for (int unsigned k = 0; k < KINDS; k++) begin
          if (latch_part_q == PART_W'(p) && latch_kind_q == 2'(k)) begin
            latch_q[p][k] <= count_hi_q[p][k];
          end
        end
      end
    end
  end

  // Drive the read data
  always_comb begin
    read_data = '0;
    if (!read_stash && read_word == WORD_OCCUPANCY) begin
      read_data = selected_occupancy;
    end else if (read_counter) begin
      read_data = read_low ? selected_lo : 32'(selected_latch);
    end
  end

endmodule
