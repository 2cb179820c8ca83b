// Maintenance engine

module bw_maint
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned NUM_WAYS = 16,
    parameter int unsigned NUM_SETS = 2048,
    parameter int unsigned CREDITS = 8
) (
    input logic clk,
    input logic rst_n,

    // Start from the register block
    input logic start,
    input maint_op_e start_op,
    input maint_scope_e start_scope,
    input logic [PART_W-1:0] start_part,
    input line_addr_t start_first,
    input line_addr_t start_last,
    output logic busy,
    output logic done,

    // Drain of leaving ways from the way power controller
    input logic drain_start,
    input logic [MAX_WAYS-1:0] drain_ways,
    output logic drain_done,

    // Slices, one element per slice
    output maint_cfg_t cfg,
    output logic [NUM_SLICES-1:0] valid,
    input logic [NUM_SLICES-1:0] ready,
    output maint_req_t [NUM_SLICES-1:0] req,
    input logic [NUM_SLICES-1:0] report,
    input logic [NUM_SLICES-1:0] again,
    input line_addr_t [NUM_SLICES-1:0] report_line,
    input logic [NUM_SLICES-1:0][WB_ENTRIES-1:0] wb_busy
);

  localparam int unsigned SET_W = $clog2(NUM_SETS);
  localparam int unsigned START_W = WAY_W;
  localparam int unsigned ENTRY_W = SET_W + START_W;
  localparam int unsigned LINE_OPS_MAX = NUM_SETS * NUM_WAYS;
  localparam int unsigned COUNT_W = $clog2(LINE_OPS_MAX + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(CREDITS + 1);
  localparam logic [SET_W-1:0] LAST_SET = SET_W'(NUM_SETS - 1);
  localparam logic [COUNT_W-1:0] CREDIT_LIMIT = COUNT_W'(CREDITS);

  if (NUM_SLICES < 1 || NUM_SLICES > MAX_SLICES || NUM_SETS < 16 || CREDITS < 1 ||
      CREDITS >= LINE_OPS_MAX) begin : g_bad_params
    $error("bw_maint: parameters outside the supported range");
  end

  typedef enum logic [1:0] {
    IDLE,
    SETUP,
    RUN,
    DRAIN
  } state_e;

  state_e state_q;
  maint_cfg_t cfg_q;
  logic drain_q;
  logic line_mode_q;
  logic run;
  logic run_lines;
  logic run_walk;

  assign run = state_q == RUN;
  assign run_lines = run && line_mode_q;
  assign run_walk = run && !line_mode_q;

  // Size the range at setup
  line_addr_t span;
  logic span_fits;

  assign span = cfg_q.last - cfg_q.first;
  assign span_fits = span < LINE_ADDR_W'(LINE_OPS_MAX);

  // Take ops from the output slots
  logic [NUM_SLICES-1:0] valid_q;
  maint_req_t [NUM_SLICES-1:0] req_q;
  logic [NUM_SLICES-1:0] take;
  logic [NUM_SLICES-1:0] slot_free;

  assign take = valid_q & ready;
  assign slot_free = ~valid_q | take;

  // Track the next line of a range and its home slice
  line_addr_t next_line_q;
  logic [SLICE_W-1:0] next_home_q;
  logic [COUNT_W-1:0] lines_left_q;
  logic line_load;
  line_addr_t line_after;

  assign line_load = run_lines && lines_left_q != '0 && (valid_q == '0 || take != '0);
  assign line_after = next_line_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_line_q  <= '0;
      next_home_q  <= '0;
      lines_left_q <= '0;
    end else if (state_q == SETUP) begin
      next_line_q  <= cfg_q.first;
      next_home_q  <= home_slice(cfg_q.first, NUM_SLICES);
      lines_left_q <= span_fits ? COUNT_W'(span) + 1'b1 : '0;
    end else if (line_load) begin
      next_line_q  <= line_after;
      next_home_q  <= home_slice(line_after, NUM_SLICES);
      lines_left_q <= lines_left_q - 1'b1;
    end
  end

  // Walk the sets of each slice
  logic [NUM_SLICES-1:0] walk_done_q;
  logic [NUM_SLICES-1:0] load;
  logic [NUM_SLICES-1:0] load_again;
  logic [NUM_SLICES-1:0] load_walk;
  logic [NUM_SLICES-1:0] retire;
  logic [NUM_SLICES-1:0] slice_clear;
  logic [NUM_SLICES-1:0][COUNT_W-1:0] tokens_q;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    logic [SET_W-1:0] walk_set_q;
    logic queue_push;
    logic queue_valid;
    logic [ENTRY_W-1:0] queue_entry;
    logic [QUEUE_COUNT_W-1:0] queue_count;
    logic queue_ready;
    logic line_here;
    logic unused_queue;

    // Queue sets that still have ways to act on, with the way to start from
    assign queue_push = run_walk && report[s] && again[s];

    bw_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(CREDITS)
    ) u_again (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (queue_push),
        .in_ready (queue_ready),
        .in_data  (report_line[s][ENTRY_W-1:0]),
        .out_valid(queue_valid),
        .out_ready(load_again[s]),
        .out_data (queue_entry),
        .count    (queue_count)
    );
    assign unused_queue = ^{queue_ready, queue_count, report_line[s][LINE_ADDR_W-1:ENTRY_W]};

    // Pick a re-entry first, then the next set while credits last
    assign line_here = line_load && next_home_q == SLICE_W'(s);
    assign load_again[s] = run_walk && slot_free[s] && queue_valid;
    assign load_walk[s] = run_walk && slot_free[s] && !queue_valid && !walk_done_q[s] &&
        tokens_q[s] < CREDIT_LIMIT;
    assign load[s] = load_again[s] || load_walk[s] || line_here;

    // Release a credit on a report that needs no re-entry
    assign retire[s] = run && report[s] && !(again[s] && !line_mode_q);
    assign slice_clear[s] = tokens_q[s] == COUNT_W'(retire[s]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        walk_set_q <= '0;
        walk_done_q[s] <= 1'b0;
        tokens_q[s] <= '0;
      end else begin
        if (state_q == SETUP) begin
          walk_set_q <= '0;
          walk_done_q[s] <= span_fits && cfg_q.filter == FILTER_RANGE;
        end else if (load_walk[s]) begin
          walk_set_q <= walk_set_q + 1'b1;
          walk_done_q[s] <= walk_set_q == LAST_SET;
        end
        tokens_q[s] <= tokens_q[s] + COUNT_W'(load_walk[s] || line_here) - COUNT_W'(retire[s]);
      end
    end

    // Hold each op until the slice takes it
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[s] <= 1'b0;
        req_q[s] <= '0;
      end else if (load[s]) begin
        valid_q[s] <= 1'b1;
        if (line_here) begin
          req_q[s] <= '{set_walk: 1'b0, line: next_line_q};
        end else begin
          req_q[s] <= '{
              set_walk: 1'b1,
              line: load_again[s] ? LINE_ADDR_W'(queue_entry) : LINE_ADDR_W'(walk_set_q)
          };
        end
      end else if (take[s]) begin
        valid_q[s] <= 1'b0;
      end
    end
  end

  // Finish when the last report arrives and nothing is left to send
  logic all_sent;
  logic finished;

  assign all_sent = line_mode_q ? lines_left_q == '0 : &walk_done_q;
  assign finished = run && all_sent && &slice_clear;

  // Wait for every write-back that was busy at the last report
  logic [NUM_SLICES-1:0][WB_ENTRIES-1:0] wb_wait_q;
  logic [NUM_SLICES-1:0][WB_ENTRIES-1:0] wb_left;
  logic complete;

  assign wb_left = wb_wait_q & wb_busy;
  assign complete = state_q == DRAIN && wb_left == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_wait_q <= '0;
    end else if (finished) begin
      wb_wait_q <= wb_busy;
    end else if (state_q == DRAIN) begin
      wb_wait_q <= wb_left;
    end
  end

  // Step the operation state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= IDLE;
      line_mode_q <= 1'b0;
    end else begin
      case (state_q)
        IDLE: if (start || drain_start) state_q <= SETUP;
        SETUP: begin
          state_q <= RUN;
          line_mode_q <= span_fits && cfg_q.filter == FILTER_RANGE;
        end
        RUN: if (finished) state_q <= DRAIN;
        DRAIN: if (complete) state_q <= IDLE;
        default: state_q <= IDLE;
      endcase
    end
  end

  // Latch the settings at the start
  // The register block never lets a software start meet a drain start. Should both come, the drain
  // wins, because a way power transition cannot end without it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= '0;
      drain_q <= 1'b0;
    end else if (state_q == IDLE && drain_start) begin
      cfg_q <= '{
          op: MAINT_CLEAN_INV,
          filter: FILTER_WAYS,
          part: '0,
          ways: drain_ways,
          first: '0,
          last: '0
      };
      drain_q <= 1'b1;
    end else if (state_q == IDLE && start) begin
      drain_q <= 1'b0;
      cfg_q.op <= start_op;
      cfg_q.part <= start_part;
      cfg_q.ways <= '0;
      cfg_q.first <= start_first;
      cfg_q.last <= start_last;
      case (start_scope)
        SCOPE_PART: cfg_q.filter <= FILTER_PART;
        SCOPE_ALL: cfg_q.filter <= FILTER_ALL;
        default: cfg_q.filter <= FILTER_RANGE;
      endcase
    end
  end

  // Show software operations only, as the drain has no status of its own
  assign busy = state_q != IDLE && !drain_q;
  assign done = complete && !drain_q;
  assign drain_done = complete && drain_q;
  assign cfg = cfg_q;
  assign valid = valid_q;
  assign req = req_q;

endmodule
