// Basswood LLC top level

module bw_llc
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned NUM_WAYS = 16,
    parameter int unsigned NUM_SETS = 2048,
    parameter int unsigned NUM_MSHRS = 48,
    parameter int unsigned NUM_PARTS = 16,
    parameter int unsigned HIST_ENTRIES = 16384
) (
    input logic clk,
    input logic rst_n,

    // Slave ports, index p = 0..3
    input  logic [NUM_PORTS-1:0]                   s_axi_awvalid,
    output logic [NUM_PORTS-1:0]                   s_axi_awready,
    input  logic [NUM_PORTS-1:0][    AXI_ID_W-1:0] s_axi_awid,
    input  logic [NUM_PORTS-1:0][      ADDR_W-1:0] s_axi_awaddr,
    input  logic [NUM_PORTS-1:0][   AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [NUM_PORTS-1:0][  AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic [NUM_PORTS-1:0][ AXI_BURST_W-1:0] s_axi_awburst,
    input  logic [NUM_PORTS-1:0]                   s_axi_awlock,
    input  logic [NUM_PORTS-1:0][             3:0] s_axi_awcache,
    input  logic [NUM_PORTS-1:0][             2:0] s_axi_awprot,
    input  logic [NUM_PORTS-1:0][             3:0] s_axi_awqos,
    input  logic [NUM_PORTS-1:0][             3:0] s_axi_awregion,
    input  logic [NUM_PORTS-1:0][AXI_AWUSER_W-1:0] s_axi_awuser,
    input  logic [NUM_PORTS-1:0]                   s_axi_wvalid,
    output logic [NUM_PORTS-1:0]                   s_axi_wready,
    input  logic [NUM_PORTS-1:0][      DATA_W-1:0] s_axi_wdata,
    input  logic [NUM_PORTS-1:0][      STRB_W-1:0] s_axi_wstrb,
    input  logic [NUM_PORTS-1:0]                   s_axi_wlast,
    output logic [NUM_PORTS-1:0]                   s_axi_bvalid,
    input  logic [NUM_PORTS-1:0]                   s_axi_bready,
    output logic [NUM_PORTS-1:0][    AXI_ID_W-1:0] s_axi_bid,
    output logic [NUM_PORTS-1:0][  AXI_RESP_W-1:0] s_axi_bresp,
    input  logic [NUM_PORTS-1:0]                   s_axi_arvalid,
    output logic [NUM_PORTS-1:0]                   s_axi_arready,
    input  logic [NUM_PORTS-1:0][    AXI_ID_W-1:0] s_axi_arid,
    input  logic [NUM_PORTS-1:0][      ADDR_W-1:0] s_axi_araddr,
    input  logic [NUM_PORTS-1:0][   AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [NUM_PORTS-1:0][  AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic [NUM_PORTS-1:0][ AXI_BURST_W-1:0] s_axi_arburst,
    input  logic [NUM_PORTS-1:0]                   s_axi_arlock,
    input  logic [NUM_PORTS-1:0][             3:0] s_axi_arcache,
    input  logic [NUM_PORTS-1:0][             2:0] s_axi_arprot,
    input  logic [NUM_PORTS-1:0][             3:0] s_axi_arqos,
    input  logic [NUM_PORTS-1:0][             3:0] s_axi_arregion,
    input  logic [NUM_PORTS-1:0][AXI_ARUSER_W-1:0] s_axi_aruser,
    output logic [NUM_PORTS-1:0]                   s_axi_rvalid,
    input  logic [NUM_PORTS-1:0]                   s_axi_rready,
    output logic [NUM_PORTS-1:0][    AXI_ID_W-1:0] s_axi_rid,
    output logic [NUM_PORTS-1:0][      DATA_W-1:0] s_axi_rdata,
    output logic [NUM_PORTS-1:0][  AXI_RESP_W-1:0] s_axi_rresp,
    output logic [NUM_PORTS-1:0]                   s_axi_rlast,

    // Memory ports, index s = 0..NUM_SLICES-1
    output logic [NUM_SLICES-1:0]                  m_axi_awvalid,
    input  logic [NUM_SLICES-1:0]                  m_axi_awready,
    output logic [NUM_SLICES-1:0][   MEM_ID_W-1:0] m_axi_awid,
    output logic [NUM_SLICES-1:0][     ADDR_W-1:0] m_axi_awaddr,
    output logic [NUM_SLICES-1:0][  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [NUM_SLICES-1:0][ AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [NUM_SLICES-1:0][AXI_BURST_W-1:0] m_axi_awburst,
    output logic [NUM_SLICES-1:0]                  m_axi_awlock,
    output logic [NUM_SLICES-1:0][            3:0] m_axi_awcache,
    output logic [NUM_SLICES-1:0][            2:0] m_axi_awprot,
    output logic [NUM_SLICES-1:0][            3:0] m_axi_awqos,
    output logic [NUM_SLICES-1:0][            3:0] m_axi_awregion,
    output logic [NUM_SLICES-1:0]                  m_axi_wvalid,
    input  logic [NUM_SLICES-1:0]                  m_axi_wready,
    output logic [NUM_SLICES-1:0][     DATA_W-1:0] m_axi_wdata,
    output logic [NUM_SLICES-1:0][     STRB_W-1:0] m_axi_wstrb,
    output logic [NUM_SLICES-1:0]                  m_axi_wlast,
    input  logic [NUM_SLICES-1:0]                  m_axi_bvalid,
    output logic [NUM_SLICES-1:0]                  m_axi_bready,
    input  logic [NUM_SLICES-1:0][   MEM_ID_W-1:0] m_axi_bid,
    input  logic [NUM_SLICES-1:0][ AXI_RESP_W-1:0] m_axi_bresp,
    output logic [NUM_SLICES-1:0]                  m_axi_arvalid,
    input  logic [NUM_SLICES-1:0]                  m_axi_arready,
    output logic [NUM_SLICES-1:0][   MEM_ID_W-1:0] m_axi_arid,
    output logic [NUM_SLICES-1:0][     ADDR_W-1:0] m_axi_araddr,
    output logic [NUM_SLICES-1:0][  AXI_LEN_W-1:0] m_axi_arlen,
    output logic [NUM_SLICES-1:0][ AXI_SIZE_W-1:0] m_axi_arsize,
    output logic [NUM_SLICES-1:0][AXI_BURST_W-1:0] m_axi_arburst,
    output logic [NUM_SLICES-1:0]                  m_axi_arlock,
    output logic [NUM_SLICES-1:0][            3:0] m_axi_arcache,
    output logic [NUM_SLICES-1:0][            2:0] m_axi_arprot,
    output logic [NUM_SLICES-1:0][            3:0] m_axi_arqos,
    output logic [NUM_SLICES-1:0][            3:0] m_axi_arregion,
    input  logic [NUM_SLICES-1:0]                  m_axi_rvalid,
    output logic [NUM_SLICES-1:0]                  m_axi_rready,
    input  logic [NUM_SLICES-1:0][   MEM_ID_W-1:0] m_axi_rid,
    input  logic [NUM_SLICES-1:0][     DATA_W-1:0] m_axi_rdata,
    input  logic [NUM_SLICES-1:0][ AXI_RESP_W-1:0] m_axi_rresp,
    input  logic [NUM_SLICES-1:0]                  m_axi_rlast,

    // APB4 register port
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // Issued-instruction counts, one per core
    input logic [NUM_CORES-1:0][CNT_W-1:0] core_issued_count,

    output logic irq,

    // Way power, one bit per way
    output logic [NUM_WAYS-1:0] way_power_req,
    input  logic [NUM_WAYS-1:0] way_power_ack
);

  // Memory-side attributes: normal non-cacheable bufferable, unprivileged data
  localparam logic [3:0] MEM_CACHE = 4'b0011;
  localparam logic [2:0] MEM_PROT = 3'b000;


  // Attributes the cache ignores
  logic unused_attributes;
  assign unused_attributes = ^{
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    s_axi_awregion,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    s_axi_arqos,
    s_axi_arregion
  };

  // Register the reset at the block edge
  // Only this register reads rst_n. Each unit and slice registers its own copy of it, so that every
  // other reset path runs between registers and is timed as data.
  logic edge_rst_n;
  logic own_rst_n;
  logic regs_rst_n;
  logic maint_rst_n;
  logic power_rst_n;

  bw_reset_pipe u_reset_edge (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_copy(edge_rst_n)
  );

  // Copy it for the units at the top
  bw_reset_pipe #(
      .COPIES(4)
  ) u_reset_top (
      .clk       (clk),
      .rst_n     (edge_rst_n),
      .rst_n_copy({power_rst_n, maint_rst_n, regs_rst_n, own_rst_n})
  );

  // Close the ports in the two cycles after every low sample of the reset
  // The logic still runs in the first cycle, and after a reset of one cycle it runs the second on its
  // state from before the reset, so none of it may reach a port.
  logic ports_open;
  assign ports_open = edge_rst_n && own_rst_n;

  // Register the issued counts once
  count_t [NUM_CORES-1:0] issued_q;

  always_ff @(posedge clk) begin
    if (!own_rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= core_issued_count;
    end
  end

  // Configuration and status
  logic regs_pready;
  logic regs_irq;
  cfg_t cfg;
  logic [NUM_REQUESTERS-1:0][PART_W-1:0] part_map_q;
  logic stash_en_q;
  logic init_done;
  slice_status_t [NUM_SLICES-1:0] slice_status;
  slice_evt_t [NUM_SLICES-1:0] slice_evt;
  tag_err_t [NUM_SLICES-1:0] tag_err;
  data_err_t [NUM_SLICES-1:0] data_err;
  wb_err_t [NUM_SLICES-1:0] wb_err;
  mem_stray_t [NUM_SLICES-1:0] stray;

  // Maintenance start and status
  logic maint_start;
  maint_op_e maint_op;
  maint_scope_e maint_scope;
  logic [PART_W-1:0] maint_part;
  line_addr_t maint_first;
  line_addr_t maint_last;
  logic maint_busy;
  logic maint_done;

  // Way power start and status
  logic way_start;
  logic [MAX_WAYS-1:0] way_enable;
  logic [WAKE_W-1:0] way_wake;
  logic way_done;
  way_power_e [MAX_WAYS-1:0] way_state;
  logic [MAX_WAYS-1:0] way_power_good;
  logic [MAX_WAYS-1:0] way_request;
  logic [MAX_WAYS-1:0] way_fault;
  logic ways_ready;

  bw_regs #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_SETS(NUM_SETS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS),
      .HIST_ENTRIES(HIST_ENTRIES)
  ) u_regs (
      .clk(clk),
      .rst_n(regs_rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(regs_pready),
      .pslverr(pslverr),
      .cfg(cfg),
      .slice_status(slice_status),
      .slice_evt(slice_evt),
      .tag_err(tag_err),
      .data_err(data_err),
      .wb_err(wb_err),
      .stray(stray),
      .init_done(init_done),
      .irq(regs_irq),
      .maint_start(maint_start),
      .maint_op(maint_op),
      .maint_scope(maint_scope),
      .maint_part(maint_part),
      .maint_first(maint_first),
      .maint_last(maint_last),
      .maint_busy(maint_busy),
      .maint_done(maint_done),
      .way_start(way_start),
      .way_enable(way_enable),
      .way_wake(way_wake),
      .way_done(way_done),
      .way_state(way_state),
      .way_power_good(way_power_good),
      .way_power_req(way_request),
      .way_fault(way_fault),
      .ways_ready(ways_ready)
  );

  // Maintenance engine
  maint_cfg_t maint_cfg;
  logic [NUM_SLICES-1:0] maint_valid;
  logic [NUM_SLICES-1:0] maint_ready;
  maint_req_t [NUM_SLICES-1:0] maint_req;
  logic [NUM_SLICES-1:0] maint_report;
  logic [NUM_SLICES-1:0] maint_again;
  line_addr_t [NUM_SLICES-1:0] maint_report_line;
  logic [NUM_SLICES-1:0][WB_ENTRIES-1:0] maint_wb_busy;
  logic drain_start;
  logic [MAX_WAYS-1:0] drain_ways;
  logic drain_done;

  bw_maint #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_WAYS  (NUM_WAYS),
      .NUM_SETS  (NUM_SETS)
  ) u_maint (
      .clk        (clk),
      .rst_n      (maint_rst_n),
      .start      (maint_start),
      .start_op   (maint_op),
      .start_scope(maint_scope),
      .start_part (maint_part),
      .start_first(maint_first),
      .start_last (maint_last),
      .busy       (maint_busy),
      .done       (maint_done),
      .cfg        (maint_cfg),
      .valid      (maint_valid),
      .ready      (maint_ready),
      .req        (maint_req),
      .report     (maint_report),
      .again      (maint_again),
      .report_line(maint_report_line),
      .wb_busy    (maint_wb_busy),
      .drain_start(drain_start),
      .drain_ways (drain_ways),
      .drain_done (drain_done)
  );

  // Way power controller
  way_power_t [NUM_SLICES-1:0] slice_power;

  bw_way_power #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_WAYS  (NUM_WAYS)
  ) u_way_power (
      .clk          (clk),
      .rst_n        (power_rst_n),
      .start        (way_start),
      .enable       (way_enable),
      .wake         (way_wake),
      .done         (way_done),
      .state        (way_state),
      .power_good   (way_power_good),
      .power_req    (way_request),
      .fault        (way_fault),
      .ready        (ways_ready),
      .way_power_req(way_power_req),
      .way_power_ack(way_power_ack),
      .drain_start  (drain_start),
      .drain_ways   (drain_ways),
      .drain_done   (drain_done),
      .slice_power  (slice_power)
  );

  // Register the requester map and the stash enable for the ports, as each slice registers its
  // configuration
  always_ff @(posedge clk) begin
    if (!own_rst_n) begin
      part_map_q <= '0;
      stash_en_q <= 1'b1;
    end else begin
      part_map_q <= cfg.part_map;
      stash_en_q <= cfg.stash_en;
    end
  end

  // Unit interfaces
  bw_axi_slave_if slave[NUM_PORTS] ();
  bw_rob_alloc_if rob[NUM_PORTS] ();
  bw_req_if port_req[NUM_PORTS] ();
  bw_req_if slice_req[NUM_PORTS*NUM_SLICES] ();
  bw_rsp_if slice_rsp[NUM_PORTS*NUM_SLICES] ();
  bw_rsp_if port_rsp[NUM_PORTS] ();
  bw_axi_mem_if mem[NUM_SLICES] ();

  // Close the APB port and the interrupt with the others
  assign pready = regs_pready && ports_open;
  assign irq = regs_irq && ports_open;

  // Slave ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    bw_req_if xbar_out[NUM_SLICES] ();
    bw_rsp_if xbar_in[NUM_SLICES] ();
    logic ingress_rst_n;
    logic rsp_xbar_rst_n;
    logic resp_rst_n;

    // Copy the reset for the port's units
    bw_reset_pipe #(
        .COPIES(3)
    ) u_reset_port (
        .clk       (clk),
        .rst_n     (edge_rst_n),
        .rst_n_copy({resp_rst_n, rsp_xbar_rst_n, ingress_rst_n})
    );

    // Flatten the slave port
    assign slave[p].awvalid = s_axi_awvalid[p];
    assign s_axi_awready[p] = slave[p].awready && ports_open;
    assign slave[p].awid = s_axi_awid[p];
    assign slave[p].awaddr = s_axi_awaddr[p];
    assign slave[p].awlen = s_axi_awlen[p];
    assign slave[p].awsize = s_axi_awsize[p];
    assign slave[p].awburst = s_axi_awburst[p];
    assign slave[p].awuser = s_axi_awuser[p];
    assign slave[p].wvalid = s_axi_wvalid[p];
    assign s_axi_wready[p] = slave[p].wready && ports_open;
    assign slave[p].wdata = s_axi_wdata[p];
    assign slave[p].wstrb = s_axi_wstrb[p];
    assign slave[p].wlast = s_axi_wlast[p];
    assign s_axi_bvalid[p] = slave[p].bvalid && ports_open;
    assign slave[p].bready = s_axi_bready[p];
    assign s_axi_bid[p] = slave[p].bid;
    assign s_axi_bresp[p] = slave[p].bresp;
    assign slave[p].arvalid = s_axi_arvalid[p];
    assign s_axi_arready[p] = slave[p].arready && ports_open;
    assign slave[p].arid = s_axi_arid[p];
    assign slave[p].araddr = s_axi_araddr[p];
    assign slave[p].arlen = s_axi_arlen[p];
    assign slave[p].arsize = s_axi_arsize[p];
    assign slave[p].arburst = s_axi_arburst[p];
    assign slave[p].aruser = s_axi_aruser[p];
    assign s_axi_rvalid[p] = slave[p].rvalid && ports_open;
    assign slave[p].rready = s_axi_rready[p];
    assign s_axi_rid[p] = slave[p].rid;
    assign s_axi_rdata[p] = slave[p].rdata;
    assign s_axi_rresp[p] = slave[p].rresp;
    assign s_axi_rlast[p] = slave[p].rlast;

    bw_ingress #(
        .NUM_SLICES(NUM_SLICES),
        .PORT_INDEX(p)
    ) u_ingress (
        .clk(clk),
        .rst_n(ingress_rst_n),
        .enable(init_done),
        .axi(slave[p]),
        .issued(issued_q),
        .part_map(part_map_q),
        .stash_en(stash_en_q),
        .rob(rob[p]),
        .req(port_req[p])
    );

    bw_req_xbar #(
        .NUM_SLICES(NUM_SLICES)
    ) u_req_xbar (
        .in (port_req[p]),
        .out(xbar_out)
    );

    bw_rsp_xbar #(
        .NUM_SLICES(NUM_SLICES)
    ) u_rsp_xbar (
        .clk(clk),
        .rst_n(rsp_xbar_rst_n),
        .in(xbar_in),
        .out(port_rsp[p])
    );

    bw_resp #(
        .PORT_INDEX(p)
    ) u_resp (
        .clk  (clk),
        .rst_n(resp_rst_n),
        .axi  (slave[p]),
        .rob  (rob[p]),
        .rsp  (port_rsp[p])
    );

    // Connect the crossbars to the slice-major arrays
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_link
      assign slice_req[s*NUM_PORTS+p].valid = xbar_out[s].valid;
      assign slice_req[s*NUM_PORTS+p].slice = xbar_out[s].slice;
      assign slice_req[s*NUM_PORTS+p].req = xbar_out[s].req;
      assign xbar_out[s].ready = slice_req[s*NUM_PORTS+p].ready;

      assign xbar_in[s].valid = slice_rsp[s*NUM_PORTS+p].valid;
      assign xbar_in[s].rsp = slice_rsp[s*NUM_PORTS+p].rsp;
      assign slice_rsp[s*NUM_PORTS+p].ready = xbar_in[s].ready;
    end
  end

  // Slices
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    bw_req_if slice_in[NUM_PORTS] ();
    bw_rsp_if slice_out[NUM_PORTS] ();
    bw_maint_if maint ();

    // Connect the engine
    assign maint.cfg = maint_cfg;
    assign maint.valid = maint_valid[s];
    assign maint.req = maint_req[s];
    assign maint_ready[s] = maint.ready;
    assign maint_report[s] = maint.done;
    assign maint_again[s] = maint.again;
    assign maint_report_line[s] = maint.done_line;
    assign maint_wb_busy[s] = maint.wb_busy;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_link
      assign slice_in[p].valid = slice_req[s*NUM_PORTS+p].valid;
      assign slice_in[p].slice = slice_req[s*NUM_PORTS+p].slice;
      assign slice_in[p].req = slice_req[s*NUM_PORTS+p].req;
      assign slice_req[s*NUM_PORTS+p].ready = slice_in[p].ready;

      assign slice_rsp[s*NUM_PORTS+p].valid = slice_out[p].valid;
      assign slice_rsp[s*NUM_PORTS+p].rsp = slice_out[p].rsp;
      assign slice_out[p].ready = slice_rsp[s*NUM_PORTS+p].ready;
    end

    bw_slice #(
        .SLICE_INDEX(s),
        .NUM_SLICES(NUM_SLICES),
        .NUM_WAYS(NUM_WAYS),
        .NUM_SETS(NUM_SETS),
        .NUM_MSHRS(NUM_MSHRS),
        .NUM_PARTS(NUM_PARTS),
        .HIST_ENTRIES(HIST_ENTRIES)
    ) u_slice (
        .clk(clk),
        .rst_n(edge_rst_n),
        .cfg(cfg),
        .issued(issued_q),
        .req(slice_in),
        .rsp(slice_out),
        .mem(mem[s]),
        .maint(maint),
        .status(slice_status[s]),
        .evt(slice_evt[s]),
        .tag_err(tag_err[s]),
        .data_err(data_err[s]),
        .wb_err(wb_err[s]),
        .stray(stray[s]),
        .way_power(slice_power[s])
    );

    // Flatten the memory port
    assign m_axi_awvalid[s] = mem[s].awvalid && ports_open;
    assign mem[s].awready = m_axi_awready[s];
    assign m_axi_awid[s] = mem[s].awid;
    assign m_axi_awaddr[s] = mem[s].awaddr;
    assign m_axi_awlen[s] = mem[s].awlen;
    assign m_axi_awsize[s] = mem[s].awsize;
    assign m_axi_awburst[s] = mem[s].awburst;
    assign m_axi_awlock[s] = 1'b0;
    assign m_axi_awcache[s] = MEM_CACHE;
    assign m_axi_awprot[s] = MEM_PROT;
    assign m_axi_awqos[s] = '0;
    assign m_axi_awregion[s] = '0;
    assign m_axi_wvalid[s] = mem[s].wvalid && ports_open;
    assign mem[s].wready = m_axi_wready[s];
    assign m_axi_wdata[s] = mem[s].wdata;
    assign m_axi_wstrb[s] = mem[s].wstrb;
    assign m_axi_wlast[s] = mem[s].wlast;
    assign mem[s].bvalid = m_axi_bvalid[s];
    assign m_axi_bready[s] = mem[s].bready && ports_open;
    assign mem[s].bid = m_axi_bid[s];
    assign mem[s].bresp = m_axi_bresp[s];
    assign m_axi_arvalid[s] = mem[s].arvalid && ports_open;
    assign mem[s].arready = m_axi_arready[s];
    assign m_axi_arid[s] = mem[s].arid;
    assign m_axi_araddr[s] = mem[s].araddr;
    assign m_axi_arlen[s] = mem[s].arlen;
    assign m_axi_arsize[s] = mem[s].arsize;
    assign m_axi_arburst[s] = mem[s].arburst;
    assign m_axi_arlock[s] = 1'b0;
    assign m_axi_arcache[s] = MEM_CACHE;
    assign m_axi_arprot[s] = MEM_PROT;
    assign m_axi_arqos[s] = '0;
    assign m_axi_arregion[s] = '0;
    assign mem[s].rvalid = m_axi_rvalid[s];
    assign m_axi_rready[s] = mem[s].rready && ports_open;
    assign mem[s].rid = m_axi_rid[s];
    assign mem[s].rdata = m_axi_rdata[s];
    assign mem[s].rresp = m_axi_rresp[s];
    assign mem[s].rlast = m_axi_rlast[s];
  end

endmodule
