// Maintenance engine as the slices read it

module bw_maint_seen
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned NUM_WAYS = 16,
    parameter int unsigned NUM_SETS = 2048,
    parameter int unsigned CREDITS = 8
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input maint_op_e start_op,
    input maint_scope_e start_scope,
    input logic [PART_W-1:0] start_part,
    input line_addr_t start_first,
    input line_addr_t start_last,
    output logic busy,
    output logic done,

    input logic drain_start,
    input logic [MAX_WAYS-1:0] drain_ways,
    output logic drain_done,

    output maint_cfg_t cfg,
    output logic [NUM_SLICES-1:0] valid,
    input logic [NUM_SLICES-1:0] ready,
    output maint_req_t [NUM_SLICES-1:0] req,
    input logic [NUM_SLICES-1:0] report,
    input logic [NUM_SLICES-1:0] again,
    input line_addr_t [NUM_SLICES-1:0] report_line,
    input logic [NUM_SLICES-1:0][WB_ENTRIES-1:0] wb_busy
);

  maint_cfg_t engine_cfg;

  bw_maint #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_SETS  (NUM_SETS),
      .CREDITS   (CREDITS)
  ) u_maint (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_op   (start_op),
      .start_scope(start_scope),
      .start_part (start_part),
      .start_first(start_first),
      .start_last (start_last),
      .busy       (busy),
      .done       (done),
      .drain_start(drain_start),
      .drain_ways (drain_ways),
      .drain_done (drain_done),
      .cfg        (engine_cfg),
      .valid      (valid),
      .ready      (ready),
      .req        (req),
      .report     (report),
      .again      (again),
      .report_line(report_line),
      .wb_busy    (wb_busy)
  );

  // Zero the line bounds outside range operations. The slices compare lines with the bounds only
  // when the filter is FILTER_RANGE, in the scope check of stage C.
  always_comb begin
    cfg = engine_cfg;
    if (engine_cfg.filter != FILTER_RANGE) begin
      cfg.first = '0;
      cfg.last  = '0;
    end
  end

endmodule
