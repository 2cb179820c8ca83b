// Cache slice

module bw_slice
  import bw_pkg::*;
#(
    parameter int unsigned SLICE_INDEX  = 0,
    parameter int unsigned NUM_SLICES   = 8,
    parameter int unsigned NUM_WAYS     = 16,
    parameter int unsigned NUM_SETS     = 2048,
    parameter int unsigned NUM_MSHRS    = 48,
    parameter int unsigned NUM_PARTS    = 16,
    parameter int unsigned HIST_ENTRIES = 16384
) (
    input logic clk,
    input logic rst_n,

    input cfg_t                   cfg,
    input count_t [NUM_CORES-1:0] issued,

    bw_req_if.dst req[NUM_PORTS],
    bw_rsp_if.src rsp[NUM_PORTS],

    bw_axi_mem_if.master mem,

    bw_maint_if.slice maint,

    input way_power_t way_power,

    output slice_status_t status,
    output slice_evt_t    evt,
    output tag_err_t      tag_err,
    output data_err_t     data_err,
    output wb_err_t       wb_err,
    output mem_stray_t    stray
);

  localparam int unsigned IN_DEPTH = 2;

  if (SLICE_INDEX >= NUM_SLICES || NUM_SLICES > MAX_SLICES) begin : g_bad_slices
    $error("bw_slice: SLICE_INDEX or NUM_SLICES out of range");
  end
  if (NUM_PARTS < 1 || NUM_PARTS > MAX_PARTS) begin : g_bad_parts
    $error("bw_slice: NUM_PARTS out of range");
  end
  localparam int unsigned OUT_DEPTH = 4;

  // Commit record, read by the testbench at this level
  logic commit_valid;
  commit_t commit;

  logic [NUM_PORTS-1:0] in_valid;
  req_t [NUM_PORTS-1:0] in_req;
  logic [NUM_PORTS-1:0] in_take;
  logic [NUM_PORTS-1:0] rsp_push;
  rsp_t [NUM_PORTS-1:0] rsp_data;
  logic [NUM_PORTS-1:0] rsp_space;

  logic walk_done;
  logic cost_init_done;
  logic cs_on;
  count_t thresh;
  logic high_cost_fill;
  logic [PART_W-1:0] high_cost_part;
  slice_evt_t pipe_evt;
  depth_t in_flight;

  logic [NUM_WAYS-1:0] repl_valid;
  logic [NUM_WAYS-1:0] repl_pending;
  logic [NUM_WAYS-1:0] repl_mask;
  logic [NUM_WAYS-1:0] repl_on;
  cost_t [NUM_WAYS-1:0] repl_cost;
  logic repl_early_ok;
  logic [NUM_WAYS-1:0] repl_early_eligible;
  logic [NUM_WAYS-1:0] repl_early_invalid;
  logic [NUM_WAYS-1:0] repl_early_candidates;
  cost_t repl_early_minimum;
  logic repl_early_decrement;
  logic repl_advance;
  logic repl_found;
  logic [WAY_W-1:0] repl_victim;
  logic repl_victim_valid;
  cost_t [NUM_WAYS-1:0] repl_cost_after;
  logic [LFSR_W-1:0] repl_lfsr;

  // Copy the reset for each unit
  // The slice's reset input reaches these registers only, which keeps every other reset path
  // between registers.
  logic own_rst_n;
  logic pipe_rst_n;
  logic repl_rst_n;
  logic fill_buf_rst_n;
  logic writeback_rst_n;
  logic cost_rst_n;

  bw_reset_pipe #(
      .COPIES(6)
  ) u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_copy({
        cost_rst_n,
        writeback_rst_n,
        fill_buf_rst_n,
        repl_rst_n,
        pipe_rst_n,
        own_rst_n
      })
  );

  // Register the configuration at the slice edge. Stage C reads the way masks before this
  // register, for the op's next cycle in stage D.
  cfg_t cfg_q;

  always_ff @(posedge clk) begin
    if (!own_rst_n) begin
      cfg_q <= cfg_reset_value(NUM_WAYS, NUM_PARTS);
    end else begin
      cfg_q <= cfg;
    end
  end

  bw_fill_if fill_ready ();
  bw_data_if data ();
  bw_fb_if fb ();
  bw_fb_wr_if fb_wr ();
  bw_wb_if wb ();
  bw_fetch_if fetch_order ();
  bw_classify_if cls ();

  // Take no request in reset or in the cycle it ends
  logic running_q;
  always_ff @(posedge clk) begin
    if (!own_rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Port input FIFOs
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
    logic [$clog2(IN_DEPTH + 1)-1:0] count;
    logic fifo_ready;

    bw_fifo #(
        .WIDTH($bits(req_t)),
        .DEPTH(IN_DEPTH),
        .FALL_THROUGH(1'b1)
    ) u_fifo (
        .clk(clk),
        .rst_n(own_rst_n),
        .in_valid(req[p].valid && running_q),
        .in_ready(fifo_ready),
        .in_data(req[p].req),
        .out_valid(in_valid[p]),
        .out_ready(in_take[p]),
        .out_data(in_req[p]),
        .count(count)
    );
    assign req[p].ready = fifo_ready && running_q;

    logic unused_count;
    assign unused_count = ^count;
  end

  bw_tag_pipe #(
      .NUM_WAYS (NUM_WAYS),
      .NUM_SETS (NUM_SETS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_pipe (
      .clk            (clk),
      .rst_n          (pipe_rst_n),
      .next_way_mask  (cfg.way_mask),
      .way_power      (way_power),
      .cost_init_done (cost_init_done),
      .walk_done      (walk_done),
      .in_valid       (in_valid),
      .in_req         (in_req),
      .in_take        (in_take),
      .maint_cfg      (maint.cfg),
      .maint_valid    (maint.valid),
      .maint_req      (maint.req),
      .maint_ready    (maint.ready),
      .maint_done     (maint.done),
      .maint_again    (maint.again),
      .maint_done_line(maint.done_line),
      .fill           (fill_ready),
      .data           (data),
      .fb             (fb),
      .wb             (wb),
      .fetch          (fetch_order),
      .cls            (cls),
      .repl_valid     (repl_valid),
      .repl_pending   (repl_pending),
      .repl_mask      (repl_mask),
      .repl_on        (repl_on),
      .repl_cost      (repl_cost),
      .repl_early_ok  (repl_early_ok),
      .repl_early_eligible(repl_early_eligible),
      .repl_early_invalid(repl_early_invalid),
      .repl_early_candidates(repl_early_candidates),
      .repl_early_minimum(repl_early_minimum),
      .repl_early_decrement(repl_early_decrement),
      .repl_advance   (repl_advance),
      .repl_found     (repl_found),
      .repl_victim    (repl_victim),
      .repl_cost_after(repl_cost_after),
      .rsp_push       (rsp_push),
      .rsp_data       (rsp_data),
      .rsp_space      (rsp_space),
      .commit_valid   (commit_valid),
      .commit         (commit),
      .evt            (pipe_evt),
      .tag_err        (tag_err),
      .data_err       (data_err)
  );

  // Output queues
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_out
    bw_out_q #(
        .DEPTH(OUT_DEPTH)
    ) u_out_q (
        .clk      (clk),
        .rst_n    (own_rst_n),
        .push     (rsp_push[p]),
        .push_data(rsp_data[p]),
        .space    (rsp_space[p]),
        .rsp      (rsp[p])
    );
  end

  bw_repl #(
      .NUM_WAYS   (NUM_WAYS),
      .SLICE_INDEX(SLICE_INDEX)
  ) u_repl (
      .clk         (clk),
      .rst_n       (repl_rst_n),
      .valid       (repl_valid),
      .pending     (repl_pending),
      .mask        (repl_mask),
      .on          (repl_on),
      .cost        (repl_cost),
      .early_ok    (repl_early_ok),
      .early_eligible(repl_early_eligible),
      .early_invalid(repl_early_invalid),
      .early_candidates(repl_early_candidates),
      .early_minimum(repl_early_minimum),
      .early_decrement(repl_early_decrement),
      .advance     (repl_advance),
      .found       (repl_found),
      .victim      (repl_victim),
      .victim_valid(repl_victim_valid),
      .cost_after  (repl_cost_after),
      .lfsr        (repl_lfsr)
  );

  bw_data_array #(
      .NUM_SETS(NUM_SETS),
      .NUM_WAYS(NUM_WAYS)
  ) u_data (
      .clk     (clk),
      .rst_n   (own_rst_n),
      .shutdown(way_power.shutdown[NUM_WAYS-1:0]),
      .data    (data)
  );

  bw_fill_buf #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_fill_buf (
      .clk  (clk),
      .rst_n(fill_buf_rst_n),
      .pipe (fb),
      .mem  (fb_wr),
      .fill (fill_ready)
  );

  bw_writeback #(
      .NUM_MSHRS(NUM_MSHRS)
  ) u_writeback (
      .clk      (clk),
      .rst_n    (writeback_rst_n),
      .issued   (issued),
      .weight   (cfg_q.qdepth_weight),
      .pipe     (wb),
      .fetch    (fetch_order),
      .fb       (fb_wr),
      .mem      (mem),
      .wb_err   (wb_err),
      .stray    (stray),
      .busy     (maint.wb_busy),
      .in_flight(in_flight)
  );

  bw_cost #(
      .NUM_PARTS   (NUM_PARTS),
      .HIST_ENTRIES(HIST_ENTRIES)
  ) u_cost (
      .clk           (clk),
      .rst_n         (cost_rst_n),
      .cfg           (cfg_q),
      .cls           (cls),
      .init_done     (cost_init_done),
      .cs_on         (cs_on),
      .thresh        (thresh),
      .high_cost_fill(high_cost_fill),
      .high_cost_part(high_cost_part)
  );

  // Observed by the testbench and the checkers only
  logic unused_observed;
  assign unused_observed = ^{commit_valid, commit, repl_victim_valid, repl_lfsr};

  // Status and events
  assign status = '{
          in_flight: in_flight,
          init_done: walk_done && cost_init_done,
          cs_on: cs_on,
          thresh: thresh
      };

  always_comb begin
    evt = pipe_evt;
    evt.high_cost_fill = high_cost_fill;
    evt.fill_part = high_cost_part;
  end

endmodule
