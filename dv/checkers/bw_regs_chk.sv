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
    input logic [IRQ_BITS-1:0] irq_enable,
    input logic                init_ok,
    input logic                maint_start,
    input logic                maint_busy,
    input logic                way_start,
    input logic [MAX_WAYS-1:0] way_enable,
    input logic                way_done,
    input logic                way_busy,
    input logic                way_flag,
    input logic                way_irq,
    input logic [MAX_WAYS-1:0] ways_on,
    input logic [MAX_WAYS-1:0] ways_new,
    input logic [  WAKE_W-1:0] way_wake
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

  // Work out the way power refusals from the register values
  logic [MAX_WAYS-1:0] strobed_ways;
  logic [MAX_WAYS-1:0] enable_value;
  logic [MAX_WAYS-1:0] mask_value;
  logic [MAX_WAYS-1:0] usable_ways;
  logic enable_stranded;
  logic enable_refusal;
  logic mask_write;
  logic command_formed;

  assign strobed_ways = MAX_WAYS'({{8{pstrb[1]}}, {8{pstrb[0]}}});
  assign enable_value = ((ways_new & ~strobed_ways) | (pwdata[MAX_WAYS-1:0] & strobed_ways)) &
      WAYS_IMPLEMENTED;
  assign mask_value = ((cfg.way_mask[paddr[5:2]] & ~strobed_ways) |
      (pwdata[MAX_WAYS-1:0] & strobed_ways)) & WAYS_IMPLEMENTED;
  assign usable_ways = ways_on & ways_new;
  assign mask_write = paddr[15:6] == REG_WAY_MASK_BASE[15:6] && paddr[1:0] == 2'b00 &&
      32'(paddr[5:2]) < NUM_PARTS;
  assign command_formed = pstrb[0] && pwdata[1:0] != 2'd0 && pwdata[5:4] != 2'd3;

  always_comb begin
    enable_stranded = 1'b0;
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      enable_stranded |= (cfg.way_mask[p] & ways_on & enable_value) == '0;
    end
  end

  assign enable_refusal = way_busy || maint_busy || !init_ok || enable_value == '0 ||
      enable_stranded;

  // Refuse exactly the writes that the way power rules forbid
  a_way_enable_refusal :
  assert property (@(posedge clk) disable iff (checks_off)
      (refused_write || accepted_write) && paddr == REG_WAY_ENABLE |->
      pslverr == $past(enable_refusal));

  a_way_mask_refusal :
  assert property (@(posedge clk) disable iff (checks_off)
      (refused_write || accepted_write) && mask_write |->
      pslverr == $past((mask_value & usable_ways) == '0));

  a_maint_refused_in_transition :
  assert property (@(posedge clk) disable iff (checks_off)
      (refused_write || accepted_write) && paddr == REG_MAINT_CMD && $past(way_busy) |-> pslverr);

  // Start a transition on an accepted write only, with the merged value
  a_way_start_on_accept :
  assert property (@(posedge clk) disable iff (checks_off)
      way_start == (accepted_write && paddr == REG_WAY_ENABLE));

  a_way_start_value :
  assert property (@(posedge clk) disable iff (checks_off)
      way_start |-> way_enable == $past(enable_value));

  a_way_busy_after_start :
  assert property (@(posedge clk) disable iff (checks_off)
      way_start |=> way_busy && !way_flag && ways_new == $past(way_enable) && $stable(ways_on));

  // Change nothing on a refused write
  a_refused_starts_nothing :
  assert property (@(posedge clk) disable iff (checks_off)
      refused_write |-> !way_start && !maint_start);

  a_refused_keeps_ways :
  assert property (@(posedge clk) disable iff (checks_off)
      refused_write && !way_done |=> $stable({ways_new, ways_on, way_busy, way_flag, way_wake}));

  // Hold the transition until the controller reports it complete
  a_way_busy_holds :
  assert property (@(posedge clk) disable iff (checks_off)
      way_busy && !way_done |=> way_busy && $stable({ways_on, ways_new}));

  a_way_busy_needs_start :
  assert property (@(posedge clk) disable iff (checks_off) !way_busy && !way_start |=> !way_busy);

  a_way_complete :
  assert property (@(posedge clk) disable iff (checks_off)
      way_busy && way_done |=> !way_busy && way_flag && way_irq && ways_on == $past(ways_new));

  a_way_flag_needs_completion :
  assert property (@(posedge clk) disable iff (checks_off)
      !way_flag && !(way_busy && way_done) |=> !way_flag);

  a_ways_settled :
  assert property (@(posedge clk) disable iff (checks_off) !way_busy |-> ways_on == ways_new);

  // Keep a way that is on and not draining in every partition mask
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_usable
    a_mask_has_usable_way :
    assert property (@(posedge clk) disable iff (checks_off)
        (cfg.way_mask[p] & usable_ways) != '0);
  end

  // Reach each refusal with no other rule refusing
  c_way_enable_refused_busy :
  cover property (@(posedge clk) disable iff (checks_off)
      refused_write && paddr == REG_WAY_ENABLE &&
      $past(way_busy && !maint_busy && init_ok && enable_value != '0 && !enable_stranded));

  c_way_enable_refused_maint :
  cover property (@(posedge clk) disable iff (checks_off)
      refused_write && paddr == REG_WAY_ENABLE &&
      $past(maint_busy && !way_busy && init_ok && enable_value != '0 && !enable_stranded));

  c_way_enable_refused_init :
  cover property (@(posedge clk) disable iff (checks_off)
      refused_write && paddr == REG_WAY_ENABLE &&
      $past(!init_ok && !way_busy && !maint_busy && enable_value != '0 && !enable_stranded));

  c_way_enable_refused_no_way :
  cover property (@(posedge clk) disable iff (checks_off)
      refused_write && paddr == REG_WAY_ENABLE &&
      $past(enable_value == '0 && !way_busy && !maint_busy && init_ok));

  c_way_enable_refused_partition :
  cover property (@(posedge clk) disable iff (checks_off)
      refused_write && paddr == REG_WAY_ENABLE &&
      $past(enable_stranded && enable_value != '0 && !way_busy && !maint_busy && init_ok));

  c_way_mask_refused_not_on :
  cover property (@(posedge clk) disable iff (checks_off)
      refused_write && mask_write && $past(mask_value != '0 && (mask_value & usable_ways) == '0));

  c_maint_refused_transition :
  cover property (@(posedge clk) disable iff (checks_off)
      refused_write && paddr == REG_MAINT_CMD &&
      $past(way_busy && !maint_busy && init_ok && command_formed));

  // Write WAY_ENABLE around the completion of a transition and in the last busy cycle of an operation
  c_way_enable_refused_at_completion :
  cover property (@(posedge clk) disable iff (checks_off)
      refused_write && paddr == REG_WAY_ENABLE &&
      $past(way_busy && way_done && !maint_busy && init_ok && enable_value != '0 && !enable_stranded));

  c_way_enable_accepted_after_completion :
  cover property (@(posedge clk) disable iff (checks_off)
      accepted_write && paddr == REG_WAY_ENABLE && $past(way_busy && way_done, 2));

  c_way_enable_refused_before_maint_done :
  cover property (@(posedge clk) disable iff (checks_off)
      refused_write && paddr == REG_WAY_ENABLE && !maint_busy &&
      $past(maint_busy && !way_busy && init_ok && enable_value != '0 && !enable_stranded));

  // Raise the way and maintenance causes under several enables
  localparam int unsigned MAINT_DONE_BIT = 2;
  localparam int unsigned WAY_DONE_BIT = 5;
  localparam logic [IRQ_BITS-1:0] BOTH_DONE_BITS = IRQ_BITS'((1 << MAINT_DONE_BIT) | (1 << WAY_DONE_BIT));

  c_irq_way_done_every_cause_enabled :
  cover property (@(posedge clk) disable iff (checks_off)
      $rose(irq_status[WAY_DONE_BIT]) && irq_enable == '1);

  c_irq_way_done_with_maint_enabled :
  cover property (@(posedge clk) disable iff (checks_off)
      $rose(irq_status[WAY_DONE_BIT]) && irq_enable == BOTH_DONE_BITS);

  c_irq_maint_done_with_way_enabled :
  cover property (@(posedge clk) disable iff (checks_off)
      $rose(irq_status[MAINT_DONE_BIT]) && irq_enable == BOTH_DONE_BITS);

  c_irq_way_done_nothing_enabled :
  cover property (@(posedge clk) disable iff (checks_off)
      $rose(irq_status[WAY_DONE_BIT]) && irq_enable == '0);

endmodule

bind bw_regs bw_regs_chk #(
    .NUM_WAYS (NUM_WAYS),
    .NUM_PARTS(NUM_PARTS),
    .IRQ_BITS (IRQ_BITS)
) u_bw_regs_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .paddr      (paddr),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .pwdata     (pwdata),
    .pstrb      (pstrb),
    .pready     (pready),
    .pslverr    (pslverr),
    .cfg        (cfg),
    .irq        (irq),
    .irq_status (irq_status_q),
    .irq_enable (irq_enable_q),
    .init_ok    (all_done),
    .maint_start(maint_start),
    .maint_busy (maint_busy),
    .way_start  (way_start),
    .way_enable (way_enable),
    .way_done   (way_done),
    .way_busy   (ways_busy),
    .way_flag   (u_ways.done_q),
    .way_irq    (irq_status_q[IRQ_WAY_DONE]),
    .ways_on    (ways_on),
    .ways_new   (ways_new),
    .way_wake   (way_wake)
);
