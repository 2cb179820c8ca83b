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
    output logic maint_busy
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
  cfg_t cfg;
  logic ports_enabled;
  maint_cfg_t engine_cfg;
  maint_req_t [NUM_SLICES-1:0] engine_req;

  // Report each slice finished once asked
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_status[s] = '{init_done: init_done[s], cs_on: 1'b1, thresh: THRESH_RESET};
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
      .slice_evt('0),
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
      .maint_done(done)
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

  logic unused;
  assign unused = ^{cfg, ports_enabled};

endmodule
