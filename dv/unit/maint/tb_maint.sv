// Maintenance unit testbench top

module tb_maint
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned NUM_WAYS = 16,
    parameter int unsigned NUM_SETS = 64,
    parameter int unsigned NUM_PARTS = 16
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic [15:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,

    // Slice stand-in
    input logic [NUM_SLICES-1:0] init_done,
    output logic [$bits(maint_cfg_t)-1:0] maint_cfg,
    output logic [NUM_SLICES-1:0] maint_valid,
    input logic [NUM_SLICES-1:0] maint_ready,
    output logic [NUM_SLICES-1:0][LINE_ADDR_W:0] maint_req,
    input logic [NUM_SLICES-1:0] maint_done,
    input logic [NUM_SLICES-1:0] maint_again,
    input logic [NUM_SLICES-1:0][LINE_ADDR_W-1:0] maint_done_line,
    input logic [NUM_SLICES-1:0][WB_ENTRIES-1:0] maint_wb_busy,
    output logic maint_busy,

    // Way power controller stand-in, with the block's outputs seen one cycle late
    input logic ways_ready,
    input logic way_done,
    input logic [2*MAX_WAYS-1:0] way_state,
    input logic [MAX_WAYS-1:0] way_power_good,
    input logic [MAX_WAYS-1:0] way_power_req,
    input logic [MAX_WAYS-1:0] way_fault,
    input logic drain_start,
    input logic [MAX_WAYS-1:0] drain_ways,
    output logic way_start_last,
    output logic [MAX_WAYS-1:0] way_enable_last,
    output logic [WAKE_W-1:0] way_wake,
    output logic drain_done_last,
    output logic maint_done_last,
    output logic maint_active,

    // Stash allocation events and the stash enable
    input logic [NUM_SLICES-1:0] stash_evt,
    input logic [NUM_SLICES-1:0][PART_W-1:0] stash_part,
    output logic stash_en
);

  slice_status_t [NUM_SLICES-1:0] slice_status;
  logic start;
  maint_op_e op;
  maint_scope_e scope;
  logic [PART_W-1:0] part;
  line_addr_t first;
  line_addr_t last;
  logic busy;
  logic done;
  logic way_start;
  logic [MAX_WAYS-1:0] way_enable;
  logic drain_done;

  typedef way_power_e [MAX_WAYS-1:0] way_states_t;
  way_states_t states;

  assign states = way_states_t'(way_state);
  cfg_t cfg;
  logic ports_enabled;
  maint_cfg_t engine_cfg;
  maint_req_t [NUM_SLICES-1:0] engine_req;

  slice_evt_t [NUM_SLICES-1:0] slice_evt;

  // Report each slice finished once asked
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_status[s] = '{init_done: init_done[s], cs_on: 1'b1, thresh: THRESH_RESET, in_flight: '0};
    end
  end

  // Send only stash allocation events
  always_comb begin
    slice_evt = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_evt[s].stash_alloc = stash_evt[s];
      slice_evt[s].access_part = stash_part[s];
    end
  end

  bw_regs #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_SETS(NUM_SETS),
      .NUM_PARTS(NUM_PARTS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'b000),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .cfg(cfg),
      .slice_status(slice_status),
      .slice_evt(slice_evt),
      .tag_err('0),
      .data_err('0),
      .wb_err('0),
      .stray('0),
      .init_done(ports_enabled),
      .irq(irq),
      .maint_start(start),
      .maint_op(op),
      .maint_scope(scope),
      .maint_part(part),
      .maint_first(first),
      .maint_last(last),
      .maint_busy(busy),
      .maint_done(done),
      .way_start(way_start),
      .way_enable(way_enable),
      .way_wake(way_wake),
      .way_done(way_done),
      .way_state(states),
      .way_power_good(way_power_good),
      .way_power_req(way_power_req),
      .way_fault(way_fault),
      .ways_ready(ways_ready)
  );

  bw_maint #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_SETS  (NUM_SETS)
  ) u_maint (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_op   (op),
      .start_scope(scope),
      .start_part (part),
      .start_first(first),
      .start_last (last),
      .busy       (busy),
      .done       (done),
      .drain_start(drain_start),
      .drain_ways (drain_ways),
      .drain_done (drain_done),
      .cfg        (engine_cfg),
      .valid      (maint_valid),
      .ready      (maint_ready),
      .req        (engine_req),
      .report     (maint_done),
      .again      (maint_again),
      .report_line(maint_done_line),
      .wb_busy    (maint_wb_busy)
  );

  assign maint_cfg = engine_cfg;
  assign maint_req = engine_req;
  assign maint_busy = busy;

  // Show one-cycle pulses to the stand-ins at the next falling edge
  always_ff @(posedge clk) begin
    way_start_last <= way_start;
    way_enable_last <= way_enable;
    drain_done_last <= drain_done;
    maint_done_last <= done;
  end

  assign maint_active = u_maint.state_q != '0;
  assign stash_en = cfg.stash_en;

  logic unused;
  assign unused = ^{cfg, ports_enabled};

endmodule
