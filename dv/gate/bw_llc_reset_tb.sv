// Netlist reset from unknown state

module bw_llc_reset_tb
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES   = 1,
    parameter int unsigned NUM_WAYS     = 8,
    parameter int unsigned SWITCH_DELAY = 4,
    parameter int unsigned RESET_CYCLES = 8,
    parameter int unsigned CHECK_CYCLES = 400
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [NUM_PORTS-1:0]                  s_axi_awvalid = '0;
  logic [NUM_PORTS-1:0]                  s_axi_awready;
  logic [NUM_PORTS-1:0][   AXI_ID_W-1:0] s_axi_awid = '0;
  logic [NUM_PORTS-1:0][     ADDR_W-1:0] s_axi_awaddr = '0;
  logic [NUM_PORTS-1:0][  AXI_LEN_W-1:0] s_axi_awlen = '0;
  logic [NUM_PORTS-1:0][ AXI_SIZE_W-1:0] s_axi_awsize = '0;
  logic [NUM_PORTS-1:0][AXI_BURST_W-1:0] s_axi_awburst = '0;
  logic [NUM_PORTS-1:0]                  s_axi_awlock = '0;
  logic [NUM_PORTS-1:0][            3:0] s_axi_awcache = '0;
  logic [NUM_PORTS-1:0][            2:0] s_axi_awprot = '0;
  logic [NUM_PORTS-1:0][            3:0] s_axi_awqos = '0;
  logic [NUM_PORTS-1:0][            3:0] s_axi_awregion = '0;
  logic [NUM_PORTS-1:0][AXI_AWUSER_W-1:0] s_axi_awuser = '0;
  logic [NUM_PORTS-1:0]                  s_axi_wvalid = '0;
  logic [NUM_PORTS-1:0]                  s_axi_wready;
  logic [NUM_PORTS-1:0][     DATA_W-1:0] s_axi_wdata = '0;
  logic [NUM_PORTS-1:0][     STRB_W-1:0] s_axi_wstrb = '0;
  logic [NUM_PORTS-1:0]                  s_axi_wlast = '0;
  logic [NUM_PORTS-1:0]                  s_axi_bvalid;
  logic [NUM_PORTS-1:0]                  s_axi_bready = '1;
  logic [NUM_PORTS-1:0][   AXI_ID_W-1:0] s_axi_bid;
  logic [NUM_PORTS-1:0][ AXI_RESP_W-1:0] s_axi_bresp;
  logic [NUM_PORTS-1:0]                  s_axi_arvalid = '0;
  logic [NUM_PORTS-1:0]                  s_axi_arready;
  logic [NUM_PORTS-1:0][   AXI_ID_W-1:0] s_axi_arid = '0;
  logic [NUM_PORTS-1:0][     ADDR_W-1:0] s_axi_araddr = '0;
  logic [NUM_PORTS-1:0][  AXI_LEN_W-1:0] s_axi_arlen = '0;
  logic [NUM_PORTS-1:0][ AXI_SIZE_W-1:0] s_axi_arsize = '0;
  logic [NUM_PORTS-1:0][AXI_BURST_W-1:0] s_axi_arburst = '0;
  logic [NUM_PORTS-1:0]                  s_axi_arlock = '0;
  logic [NUM_PORTS-1:0][            3:0] s_axi_arcache = '0;
  logic [NUM_PORTS-1:0][            2:0] s_axi_arprot = '0;
  logic [NUM_PORTS-1:0][            3:0] s_axi_arqos = '0;
  logic [NUM_PORTS-1:0][            3:0] s_axi_arregion = '0;
  logic [NUM_PORTS-1:0][AXI_ARUSER_W-1:0] s_axi_aruser = '0;
  logic [NUM_PORTS-1:0]                  s_axi_rvalid;
  logic [NUM_PORTS-1:0]                  s_axi_rready = '1;
  logic [NUM_PORTS-1:0][   AXI_ID_W-1:0] s_axi_rid;
  logic [NUM_PORTS-1:0][     DATA_W-1:0] s_axi_rdata;
  logic [NUM_PORTS-1:0][ AXI_RESP_W-1:0] s_axi_rresp;
  logic [NUM_PORTS-1:0]                  s_axi_rlast;

  logic [NUM_SLICES-1:0]                  m_axi_awvalid;
  logic [NUM_SLICES-1:0]                  m_axi_awready = '0;
  logic [NUM_SLICES-1:0][   MEM_ID_W-1:0] m_axi_awid;
  logic [NUM_SLICES-1:0][     ADDR_W-1:0] m_axi_awaddr;
  logic [NUM_SLICES-1:0][  AXI_LEN_W-1:0] m_axi_awlen;
  logic [NUM_SLICES-1:0][ AXI_SIZE_W-1:0] m_axi_awsize;
  logic [NUM_SLICES-1:0][AXI_BURST_W-1:0] m_axi_awburst;
  logic [NUM_SLICES-1:0]                  m_axi_awlock;
  logic [NUM_SLICES-1:0][            3:0] m_axi_awcache;
  logic [NUM_SLICES-1:0][            2:0] m_axi_awprot;
  logic [NUM_SLICES-1:0][            3:0] m_axi_awqos;
  logic [NUM_SLICES-1:0][            3:0] m_axi_awregion;
  logic [NUM_SLICES-1:0]                  m_axi_wvalid;
  logic [NUM_SLICES-1:0]                  m_axi_wready = '0;
  logic [NUM_SLICES-1:0][     DATA_W-1:0] m_axi_wdata;
  logic [NUM_SLICES-1:0][     STRB_W-1:0] m_axi_wstrb;
  logic [NUM_SLICES-1:0]                  m_axi_wlast;
  logic [NUM_SLICES-1:0]                  m_axi_bvalid = '0;
  logic [NUM_SLICES-1:0]                  m_axi_bready;
  logic [NUM_SLICES-1:0][   MEM_ID_W-1:0] m_axi_bid = '0;
  logic [NUM_SLICES-1:0][ AXI_RESP_W-1:0] m_axi_bresp = '0;
  logic [NUM_SLICES-1:0]                  m_axi_arvalid;
  logic [NUM_SLICES-1:0]                  m_axi_arready = '0;
  logic [NUM_SLICES-1:0][   MEM_ID_W-1:0] m_axi_arid;
  logic [NUM_SLICES-1:0][     ADDR_W-1:0] m_axi_araddr;
  logic [NUM_SLICES-1:0][  AXI_LEN_W-1:0] m_axi_arlen;
  logic [NUM_SLICES-1:0][ AXI_SIZE_W-1:0] m_axi_arsize;
  logic [NUM_SLICES-1:0][AXI_BURST_W-1:0] m_axi_arburst;
  logic [NUM_SLICES-1:0]                  m_axi_arlock;
  logic [NUM_SLICES-1:0][            3:0] m_axi_arcache;
  logic [NUM_SLICES-1:0][            2:0] m_axi_arprot;
  logic [NUM_SLICES-1:0][            3:0] m_axi_arqos;
  logic [NUM_SLICES-1:0][            3:0] m_axi_arregion;
  logic [NUM_SLICES-1:0]                  m_axi_rvalid = '0;
  logic [NUM_SLICES-1:0]                  m_axi_rready;
  logic [NUM_SLICES-1:0][   MEM_ID_W-1:0] m_axi_rid = '0;
  logic [NUM_SLICES-1:0][     DATA_W-1:0] m_axi_rdata = '0;
  logic [NUM_SLICES-1:0][ AXI_RESP_W-1:0] m_axi_rresp = '0;
  logic [NUM_SLICES-1:0]                  m_axi_rlast = '0;

  logic [15:0] paddr = '0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  logic [NUM_CORES-1:0][CNT_W-1:0] core_issued_count = '0;
  logic irq;

  logic [NUM_WAYS-1:0] way_power_req;
  logic [NUM_WAYS-1:0] way_power_ack;
  logic [SWITCH_DELAY-1:0][NUM_WAYS-1:0] switch_q = '0;

  bw_llc u_llc (.*);

  always #1 clk = ~clk;

  // Supply switches that report power-good a few cycles after each request
  always_ff @(posedge clk) begin
    switch_q <= {switch_q[SWITCH_DELAY-2:0], way_power_req};
  end
  assign way_power_ack = switch_q[SWITCH_DELAY-1];

  // Handshake and status outputs that must be known once reset is released
  logic [NUM_PORTS-1:0] port_control;
  logic [NUM_SLICES-1:0] memory_control;
  assign port_control = s_axi_awready ^ s_axi_wready ^ s_axi_bvalid ^ s_axi_arready ^
      s_axi_rvalid ^ s_axi_rlast;
  assign memory_control = m_axi_awvalid ^ m_axi_wvalid ^ m_axi_wlast ^ m_axi_bready ^
      m_axi_arvalid ^ m_axi_rready;

  int unsigned unknown_cycles;
  int unsigned data_unknown_cycles;

  initial begin
    $display("reset: holding rst_n low for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    $display("reset: released, checking control outputs for %0d cycles", CHECK_CYCLES);
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #0.5;
      if ($isunknown({port_control, memory_control, pready, pslverr, irq, way_power_req})) begin
        if (unknown_cycles < 10) begin
          $display("reset: cycle %0d: unknown control output: s_axi awready %b wready %b bvalid %b arready %b rvalid %b rlast %b, m_axi awvalid %b wvalid %b bready %b arvalid %b rready %b, pready %b pslverr %b irq %b way_power_req %b",
                   cycle, s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid,
                   s_axi_rlast, m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid,
                   m_axi_rready, pready, pslverr, irq, way_power_req);
        end
        unknown_cycles++;
      end
      if ($isunknown({s_axi_bid, s_axi_bresp, s_axi_rid, s_axi_rresp, m_axi_awid, m_axi_awaddr,
                      m_axi_arid, m_axi_araddr, prdata})) begin
        data_unknown_cycles++;
      end
      if (cycle % 100 == 0) begin
        $display("reset: cycle %0d, arready %b, %0d cycles with an unknown control output so far",
                 cycle, s_axi_arready, unknown_cycles);
      end
    end

    // Data and ID outputs may be unknown while no valid is asserted, so they are only counted
    $display("reset: %0d of %0d cycles had an unknown ID, response, address or prdata bit",
             data_unknown_cycles, CHECK_CYCLES);
    $display("reset: unknown at the end: bid %b bresp %b rid %b rresp %b awid %b awaddr %b arid %b araddr %b prdata %b",
             $isunknown(s_axi_bid), $isunknown(s_axi_bresp), $isunknown(s_axi_rid),
             $isunknown(s_axi_rresp), $isunknown(m_axi_awid), $isunknown(m_axi_awaddr),
             $isunknown(m_axi_arid), $isunknown(m_axi_araddr), $isunknown(prdata));
    if (unknown_cycles != 0) begin
      $error("reset: FAILED, %0d of %0d cycles had an unknown control output", unknown_cycles,
             CHECK_CYCLES);
    end else begin
      $display("reset: PASSED, every control output known in all %0d cycles", CHECK_CYCLES);
    end
    $finish;
  end

endmodule
