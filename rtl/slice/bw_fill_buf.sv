// Fill buffers

module bw_fill_buf #(
    parameter int unsigned NUM_MSHRS = 48
) (
    input logic clk,
    input logic rst_n,
    bw_fb_if.buffer pipe,
    bw_fb_wr_if.buffer mem,
    bw_fill_if.src fill
);

  import bw_pkg::*;

  localparam int unsigned EVENTS = 3;
  localparam int unsigned EVENT_COUNT_W = 2;
  localparam int unsigned PTR_W = $clog2(NUM_MSHRS);
  localparam int unsigned ENTRY_W = PTR_W;
  localparam int unsigned COUNT_W = $clog2(NUM_MSHRS + 1);
  localparam logic [PTR_W:0] DEPTH = (PTR_W + 1)'(NUM_MSHRS);

  if (NUM_MSHRS < 2 || NUM_MSHRS > MAX_MSHRS) begin : g_bad_mshrs
    $error("bw_fill_buf: NUM_MSHRS out of range");
  end

  line_data_t data_q[NUM_MSHRS];
  byte_mask_t merged_q[NUM_MSHRS];
  word_mask_t poison_q[NUM_MSHRS];
  logic [NUM_MSHRS-1:0] err_q;
  logic [ENTRY_W-1:0] read_entry;
  logic [ENTRY_W-1:0] mem_entry;
  logic unused_index;

  // Indices arrive at the package width
  assign read_entry = pipe.rd_idx[ENTRY_W-1:0];
  assign mem_entry = mem.idx[ENTRY_W-1:0];
  assign unused_index = ^{pipe.rd_idx, mem.idx};

  // Buffer entries
  for (genvar entry = 0; entry < NUM_MSHRS; entry++) begin : g_entry
    logic alloc_hit;
    logic merge_hit;
    logic mem_hit;
    logic line_hit;
    byte_mask_t merge_bytes;
    byte_mask_t mem_bytes;
    byte_mask_t line_bytes;

    assign alloc_hit = pipe.alloc && pipe.alloc_idx == MSHR_W'(entry);
    assign merge_hit = pipe.merge && pipe.merge_idx == MSHR_W'(entry);
    assign mem_hit = mem.valid && mem.idx == MSHR_W'(entry);
    assign line_hit = pipe.line_wr && pipe.line_idx == MSHR_W'(entry);

    // Merged bytes win over memory, copies and self-fill data
    assign merge_bytes = merge_hit ? pipe.merge_mask : '0;
    assign mem_bytes = mem_hit ? mem.mask & ~merged_q[entry] & ~merge_bytes : '0;
    assign line_bytes = line_hit ? ~merged_q[entry] & ~merge_bytes & ~mem_bytes : '0;

    always_ff @(posedge clk) begin
      for (int unsigned index = 0; index < LINE_BYTES; index++) begin
        if (merge_bytes[index]) begin
          data_q[entry][index*8+:8] <= pipe.merge_data[index*8+:8];
        end else if (mem_bytes[index]) begin
          data_q[entry][index*8+:8] <= mem.data[index*8+:8];
        end else if (line_bytes[index]) begin
          data_q[entry][index*8+:8] <= pipe.line_data[index*8+:8];
        end
      end
    end

    // Track merges, poison and errors
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        merged_q[entry] <= '0;
        poison_q[entry] <= '0;
        err_q[entry] <= 1'b0;
      end else if (alloc_hit) begin
        merged_q[entry] <= '0;
        poison_q[entry] <= '0;
        err_q[entry] <= 1'b0;
      end else begin
        merged_q[entry] <= merged_q[entry] | merge_bytes;
        poison_q[entry] <= poison_q[entry] | (mem_hit ? mem.poison : '0) |
            (line_hit ? pipe.line_poison : '0);
        err_q[entry] <= err_q[entry] || (mem_hit && mem.err);
      end
    end
  end

  // Read for the fill op. A poisoned word wholly covered by merges reads as good. The compare with
  // NUM_MSHRS keeps the read inside the buffers when their count is not a power of two.
  line_data_t read_data;
  byte_mask_t read_merged;
  word_mask_t read_poison;

  always_comb begin
    read_data = '0;
    read_merged = '0;
    read_poison = '0;
    if (32'(read_entry) < NUM_MSHRS) begin
      read_data = data_q[read_entry];
      read_merged = merged_q[read_entry];
      read_poison = poison_q[read_entry];
    end
  end

  always_comb begin
    pipe.rd_data   = read_data;
    pipe.rd_merged = read_merged;
    for (int unsigned word = 0; word < WORDS; word++) begin
      pipe.rd_poison[word] = read_poison[word] && !(&read_merged[word*WORD_BYTES+:WORD_BYTES]);
    end
  end

  // Collect this cycle's fill-ready events in order
  logic [EVENTS-1:0] event_valid;
  fill_t [EVENTS-1:0] event_fill;
  fill_t [3:0] slot;
  logic [EVENT_COUNT_W-1:0] event_count;

  assign event_valid[0] = mem.valid && mem.last;
  assign event_fill[0] = '{
          mshr: mem.idx,
          src: mem.source,
          now: mem.now,
          depth: mem.depth,
          weight: mem.weight,
          err: (32'(mem_entry) < NUM_MSHRS && err_q[mem_entry]) || mem.err
      };
  assign event_valid[1] = pipe.line_wr;
  assign event_fill[1] = '{
          mshr: pipe.line_idx,
          src: SRC_SELF,
          now: '0,
          depth: '0,
          weight: '0,
          err: 1'b0
      };
  assign event_valid[2] = pipe.merge && pipe.merge_complete;
  assign event_fill[2] = '{
          mshr: pipe.merge_idx,
          src: SRC_FULL,
          now: '0,
          depth: '0,
          weight: '0,
          err: 1'b0
      };

  assign event_count = EVENT_COUNT_W'(event_valid[0]) + EVENT_COUNT_W'(event_valid[1]) +
      EVENT_COUNT_W'(event_valid[2]);
  assign slot[0] = event_valid[0] ? event_fill[0] : event_valid[1] ? event_fill[1] : event_fill[2];
  assign slot[1] = event_valid[0] && event_valid[1] ? event_fill[1] : event_fill[2];
  assign slot[2] = event_fill[2];

  // Repeat the last slot, because the store index below can name a fourth slot in the text although
  // no cycle stores from it. Four slots keep that read inside the array without a compare.
  assign slot[3] = event_fill[2];

  // Queue events, falling through when empty. One pending event per MSHR bounds the depth.
  fill_t queue_q[NUM_MSHRS];
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic empty;
  logic bypass;
  logic pop;
  logic [EVENT_COUNT_W-1:0] store_count;

  assign empty = count_q == '0;
  assign fill.valid = !empty || event_count != '0;
  assign fill.fill = empty ? slot[0] : 32'(head_q) < NUM_MSHRS ? queue_q[head_q] : '0;
  assign bypass = empty && fill.ready && event_count != '0;
  assign pop = !empty && fill.ready;
  assign store_count = event_count - EVENT_COUNT_W'(bypass);

  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] pointer,
                                               logic [EVENT_COUNT_W-1:0] step);
    logic [PTR_W:0] sum;
    sum = (PTR_W + 1)'(pointer) + (PTR_W + 1)'(step);
    return PTR_W'(sum >= DEPTH ? sum - DEPTH : sum);
  endfunction

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < EVENTS; index++) begin
      if (index < 32'(store_count)) begin
        queue_q[advance(tail_q, EVENT_COUNT_W'(index))] <= slot[index+32'(bypass)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      tail_q  <= advance(tail_q, store_count);
      head_q  <= advance(head_q, EVENT_COUNT_W'(pop));
      count_q <= count_q + COUNT_W'(store_count) - COUNT_W'(pop);
    end
  end

endmodule
