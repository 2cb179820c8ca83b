// Supply fault interrupt cover points

module bw_way_fault_irq_cover
  import bw_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic        pwdata_fault,
    input logic        pstrb0,
    input logic        pready,
    input logic        fault_irq
);

  // Stay silent until the first reset and at each edge that releases reset
  // The reset copies and the testbench's reset start from random state and can read low for up to
  // three edges before the first reset reaches the unit, so a reset counts once it was low at four.
  logic reset_seen = 1'b0;
  logic [1:0] reset_lows_q = '0;
  logic running_q = 1'b0;
  logic checks_off;

  assign checks_off = !rst_n || !running_q;

  always_ff @(posedge clk) begin
    reset_lows_q <= rst_n ? '0 : reset_lows_q + 2'(reset_lows_q != '1);
    if (!rst_n && reset_lows_q == '1) begin
      reset_seen <= 1'b1;
    end
    running_q <= reset_seen && rst_n;
  end

  // Note a write of 1 to IRQ_STATUS bit 6
  logic clear_q;

  always_ff @(posedge clk) begin
    clear_q <= psel && penable && pready && pwrite && paddr == REG_IRQ_STATUS && pstrb0 && pwdata_fault;
  end

  // Cover a fault that sets the bit in the cycle its clear acts, and a reset with the bit set
  c_supply_fault_meets_irq_clear :
  cover property (@(posedge clk) disable iff (checks_off) clear_q && fault_irq);

  c_supply_fault_irq_at_reset :
  cover property (@(posedge clk) disable iff (!reset_seen) !rst_n && fault_irq);

endmodule

bind bw_regs bw_way_fault_irq_cover u_bw_way_fault_irq_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .paddr       (paddr),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .pwdata_fault(pwdata[6]),
    .pstrb0      (pstrb[0]),
    .pready      (pready),
    .fault_irq   (irq_status_q[6])
);
