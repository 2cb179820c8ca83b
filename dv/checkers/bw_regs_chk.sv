// Register block checker

module bw_regs_chk
  import bw_pkg::*;
#(
    parameter int unsigned NUM_WAYS  = 16,
    parameter int unsigned NUM_PARTS = 16,
    parameter int unsigned IRQ_BITS  = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic [        15:0] paddr,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [        31:0] pwdata,
    input logic [         3:0] pstrb,
    input logic                pready,
    input logic                pslverr,
    input cfg_t                cfg,
    input logic                irq,
    input logic [IRQ_BITS-1:0] irq_status,
    input logic [IRQ_BITS-1:0] irq_enable
);

  // Stay silent until the first reset and at each edge that releases reset
  // The reset copies and the testbench's reset start from random state and can read low for up to
  // three edges before the first reset reaches the unit, so a reset counts once it was low at four.
  // Simulation may start from random state, and the unit's reset is a register that changes at the
  // release edge, where a simulator may evaluate disable iff on its new value.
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

  localparam logic [MAX_WAYS-1:0] WAYS_IMPLEMENTED = MAX_WAYS'((1 << NUM_WAYS) - 1);

  logic access;
  logic refused_write;
  logic accepted_write;
  cfg_t cfg_settled;

  assign access = psel && penable;
  assign refused_write = access && pready && pwrite && pslverr;
  assign accepted_write = access && pready && pwrite && !pslverr;

  // Mask the load pulse out of the configuration
  always_comb begin
    cfg_settled = cfg;
    cfg_settled.thresh_load = 1'b0;
  end

  // Judge the master two cycles late
  // The unit's reset follows the block's reset by two cycles, and the master may drop or change a
  // transfer in its own reset. Each rule of the master is therefore checked two cycles late, once
  // the unit's reset shows that neither side was in reset over the cycles that the rule spans.
  logic [2:0] settled_q = '0;
  logic judged;

  always_ff @(posedge clk) begin
    settled_q <= {settled_q[1:0], rst_n && reset_seen};
  end

  assign judged = &settled_q;

  // Check the APB transfer shape
  a_access_after_setup :
  assert property (@(posedge clk) disable iff (checks_off)
      judged && $past(access, 2) |-> $past(psel && (!penable || !pready), 3));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (checks_off)
      judged && $past(psel && !penable, 3) |-> $past(psel && penable, 2));

  a_payload_stable :
  assert property (@(posedge clk) disable iff (checks_off)
      judged && $past(access, 2) |->
      $past({paddr, pwrite, pwdata, pstrb}, 2) == $past({paddr, pwrite, pwdata, pstrb}, 3));

  // Wait only in a cycle that ends in a reset edge or follows one
  a_pready_outside_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) pready == (rst_n && $past(rst_n)));

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (checks_off) !access |-> !pslverr);

  // Check configuration invariants
  a_limits_ordered :
  assert property (@(posedge clk) disable iff (checks_off) cfg.thresh_lo <= cfg.thresh_hi);

  a_band_ordered :
  assert property (@(posedge clk) disable iff (checks_off) cfg.band_lo <= cfg.band_hi);

  a_period_range :
  assert property (@(posedge clk) disable iff (checks_off)
      32'(cfg.period_log2) >= PERIOD_LOG2_MIN && 32'(cfg.period_log2) <= PERIOD_LOG2_MAX);

  a_mode_legal :
  assert property (@(posedge clk) disable iff (checks_off) cfg.mode != 2'd3);

  for (genvar p = 0; p < MAX_PARTS; p++) begin : g_part
    if (p < NUM_PARTS) begin : g_implemented
      a_mask_has_way :
      assert property (@(posedge clk) disable iff (checks_off) (cfg.way_mask[p] & WAYS_IMPLEMENTED) != '0);
    end else begin : g_absent
      a_mask_empty :
      assert property (@(posedge clk) disable iff (checks_off) cfg.way_mask[p] == '0);
    end
    a_mask_implemented_ways :
    assert property (@(posedge clk) disable iff (checks_off) (cfg.way_mask[p] & ~WAYS_IMPLEMENTED) == '0);
  end

  for (genvar r = 0; r < NUM_REQUESTERS; r++) begin : g_requester
    a_partition_exists :
    assert property (@(posedge clk) disable iff (checks_off) 32'(cfg.part_map[r]) < NUM_PARTS);
  end

  // Pulse the load for one cycle
  a_load_pulse :
  assert property (@(posedge clk) disable iff (checks_off) cfg.thresh_load |=> !cfg.thresh_load);

  // Check write effects in the cycle after the access phase. The block drives its stored
  // registers, and every reader registers them again, so a write acts there a cycle later.
  a_refused_write_keeps_cfg :
  assert property (@(posedge clk) disable iff (checks_off) refused_write |=> cfg_settled == $past(
      cfg_settled
  ));

  a_mode_write_effect :
  assert property (@(posedge clk) disable iff (checks_off)
      accepted_write && paddr == REG_POLICY_MODE && pstrb[0] |=> cfg.mode == $past(
      pwdata[1:0]
  ));

  a_limits_write_effect :
  assert property (@(posedge clk) disable iff (checks_off)
      accepted_write && paddr == REG_THRESH_LIMITS && pstrb == 4'hF |=>
      {cfg.thresh_hi, cfg.thresh_lo} == $past(
      pwdata
  ));

  a_thresh_init_load :
  assert property (@(posedge clk) disable iff (checks_off)
      accepted_write && paddr == REG_THRESH_INIT |=> cfg.thresh_load);

  // Check the interrupt level
  a_irq_level :
  assert property (@(posedge clk) disable iff (checks_off) irq == |(irq_status & irq_enable));

endmodule

bind bw_regs bw_regs_chk #(
    .NUM_WAYS (NUM_WAYS),
    .NUM_PARTS(NUM_PARTS),
    .IRQ_BITS (IRQ_BITS)
) u_bw_regs_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .paddr     (paddr),
    .psel      (psel),
    .penable   (penable),
    .pwrite    (pwrite),
    .pwdata    (pwdata),
    .pstrb     (pstrb),
    .pready    (pready),
    .pslverr   (pslverr),
    .cfg       (cfg),
    .irq       (irq),
    .irq_status(irq_status_q),
    .irq_enable(irq_enable_q)
);
