// Basswood LLC testbench wrapper

`define BW_TB_SLAVE_PORTS(p) \
    input  logic                   s``p``_axi_awvalid, \
    output logic                   s``p``_axi_awready, \
    input  logic [AXI_ID_W-1:0]    s``p``_axi_awid, \
    input  logic [ADDR_W-1:0]      s``p``_axi_awaddr, \
    input  logic [AXI_LEN_W-1:0]   s``p``_axi_awlen, \
    input  logic [AXI_SIZE_W-1:0]  s``p``_axi_awsize, \
    input  logic [AXI_BURST_W-1:0] s``p``_axi_awburst, \
    input  logic                   s``p``_axi_awlock, \
    input  logic [3:0]             s``p``_axi_awcache, \
    input  logic [2:0]             s``p``_axi_awprot, \
    input  logic [3:0]             s``p``_axi_awqos, \
    input  logic [3:0]             s``p``_axi_awregion, \
    input  logic [AXI_AWUSER_W-1:0] s``p``_axi_awuser, \
    input  logic                   s``p``_axi_wvalid, \
    output logic                   s``p``_axi_wready, \
    input  logic [DATA_W-1:0]      s``p``_axi_wdata, \
    input  logic [STRB_W-1:0]      s``p``_axi_wstrb, \
    input  logic                   s``p``_axi_wlast, \
    output logic                   s``p``_axi_bvalid, \
    input  logic                   s``p``_axi_bready, \
    output logic [AXI_ID_W-1:0]    s``p``_axi_bid, \
    output logic [AXI_RESP_W-1:0]  s``p``_axi_bresp, \
    input  logic                   s``p``_axi_arvalid, \
    output logic                   s``p``_axi_arready, \
    input  logic [AXI_ID_W-1:0]    s``p``_axi_arid, \
    input  logic [ADDR_W-1:0]      s``p``_axi_araddr, \
    input  logic [AXI_LEN_W-1:0]   s``p``_axi_arlen, \
    input  logic [AXI_SIZE_W-1:0]  s``p``_axi_arsize, \
    input  logic [AXI_BURST_W-1:0] s``p``_axi_arburst, \
    input  logic                   s``p``_axi_arlock, \
    input  logic [3:0]             s``p``_axi_arcache, \
    input  logic [2:0]             s``p``_axi_arprot, \
    input  logic [3:0]             s``p``_axi_arqos, \
    input  logic [3:0]             s``p``_axi_arregion, \
    input  logic [AXI_ARUSER_W-1:0] s``p``_axi_aruser, \
    output logic                   s``p``_axi_rvalid, \
    input  logic                   s``p``_axi_rready, \
    output logic [AXI_ID_W-1:0]    s``p``_axi_rid, \
    output logic [DATA_W-1:0]      s``p``_axi_rdata, \
    output logic [AXI_RESP_W-1:0]  s``p``_axi_rresp, \
    output logic                   s``p``_axi_rlast,

`define BW_TB_MEM_PORTS(s) \
    output logic                   m``s``_axi_awvalid, \
    input  logic                   m``s``_axi_awready, \
    output logic [MEM_ID_W-1:0]    m``s``_axi_awid, \
    output logic [ADDR_W-1:0]      m``s``_axi_awaddr, \
    output logic [AXI_LEN_W-1:0]   m``s``_axi_awlen, \
    output logic [AXI_SIZE_W-1:0]  m``s``_axi_awsize, \
    output logic [AXI_BURST_W-1:0] m``s``_axi_awburst, \
    output logic                   m``s``_axi_awlock, \
    output logic [3:0]             m``s``_axi_awcache, \
    output logic [2:0]             m``s``_axi_awprot, \
    output logic [3:0]             m``s``_axi_awqos, \
    output logic [3:0]             m``s``_axi_awregion, \
    output logic                   m``s``_axi_wvalid, \
    input  logic                   m``s``_axi_wready, \
    output logic [DATA_W-1:0]      m``s``_axi_wdata, \
    output logic [STRB_W-1:0]      m``s``_axi_wstrb, \
    output logic                   m``s``_axi_wlast, \
    input  logic                   m``s``_axi_bvalid, \
    output logic                   m``s``_axi_bready, \
    input  logic [MEM_ID_W-1:0]    m``s``_axi_bid, \
    input  logic [AXI_RESP_W-1:0]  m``s``_axi_bresp, \
    output logic                   m``s``_axi_arvalid, \
    input  logic                   m``s``_axi_arready, \
    output logic [MEM_ID_W-1:0]    m``s``_axi_arid, \
    output logic [ADDR_W-1:0]      m``s``_axi_araddr, \
    output logic [AXI_LEN_W-1:0]   m``s``_axi_arlen, \
    output logic [AXI_SIZE_W-1:0]  m``s``_axi_arsize, \
    output logic [AXI_BURST_W-1:0] m``s``_axi_arburst, \
    output logic                   m``s``_axi_arlock, \
    output logic [3:0]             m``s``_axi_arcache, \
    output logic [2:0]             m``s``_axi_arprot, \
    output logic [3:0]             m``s``_axi_arqos, \
    output logic [3:0]             m``s``_axi_arregion, \
    input  logic                   m``s``_axi_rvalid, \
    output logic                   m``s``_axi_rready, \
    input  logic [MEM_ID_W-1:0]    m``s``_axi_rid, \
    input  logic [DATA_W-1:0]      m``s``_axi_rdata, \
    input  logic [AXI_RESP_W-1:0]  m``s``_axi_rresp, \
    input  logic                   m``s``_axi_rlast,

`define BW_TB_SLAVE_CONNECT(p) \
  assign s_axi_awvalid[p] = s``p``_axi_awvalid; \
  assign s``p``_axi_awready = s_axi_awready[p]; \
  assign s_axi_awid[p] = s``p``_axi_awid; \
  assign s_axi_awaddr[p] = s``p``_axi_awaddr; \
  assign s_axi_awlen[p] = s``p``_axi_awlen; \
  assign s_axi_awsize[p] = s``p``_axi_awsize; \
  assign s_axi_awburst[p] = s``p``_axi_awburst; \
  assign s_axi_awlock[p] = s``p``_axi_awlock; \
  assign s_axi_awcache[p] = s``p``_axi_awcache; \
  assign s_axi_awprot[p] = s``p``_axi_awprot; \
  assign s_axi_awqos[p] = s``p``_axi_awqos; \
  assign s_axi_awregion[p] = s``p``_axi_awregion; \
  assign s_axi_awuser[p] = s``p``_axi_awuser; \
  assign s_axi_wvalid[p] = s``p``_axi_wvalid; \
  assign s``p``_axi_wready = s_axi_wready[p]; \
  assign s_axi_wdata[p] = s``p``_axi_wdata; \
  assign s_axi_wstrb[p] = s``p``_axi_wstrb; \
  assign s_axi_wlast[p] = s``p``_axi_wlast; \
  assign s``p``_axi_bvalid = s_axi_bvalid[p]; \
  assign s_axi_bready[p] = s``p``_axi_bready; \
  assign s``p``_axi_bid = s_axi_bid[p]; \
  assign s``p``_axi_bresp = s_axi_bresp[p]; \
  assign s_axi_arvalid[p] = s``p``_axi_arvalid; \
  assign s``p``_axi_arready = s_axi_arready[p]; \
  assign s_axi_arid[p] = s``p``_axi_arid; \
  assign s_axi_araddr[p] = s``p``_axi_araddr; \
  assign s_axi_arlen[p] = s``p``_axi_arlen; \
  assign s_axi_arsize[p] = s``p``_axi_arsize; \
  assign s_axi_arburst[p] = s``p``_axi_arburst; \
  assign s_axi_arlock[p] = s``p``_axi_arlock; \
  assign s_axi_arcache[p] = s``p``_axi_arcache; \
  assign s_axi_arprot[p] = s``p``_axi_arprot; \
  assign s_axi_arqos[p] = s``p``_axi_arqos; \
  assign s_axi_arregion[p] = s``p``_axi_arregion; \
  assign s_axi_aruser[p] = s``p``_axi_aruser; \
  assign s``p``_axi_rvalid = s_axi_rvalid[p]; \
  assign s_axi_rready[p] = s``p``_axi_rready; \
  assign s``p``_axi_rid = s_axi_rid[p]; \
  assign s``p``_axi_rdata = s_axi_rdata[p]; \
  assign s``p``_axi_rresp = s_axi_rresp[p]; \
  assign s``p``_axi_rlast = s_axi_rlast[p];

`define BW_TB_MEM_CONNECT(s) \
  if (s < NUM_SLICES) begin : g_mem``s \
    assign m``s``_axi_awvalid = m_axi_awvalid[s]; \
    assign m_axi_awready[s] = m``s``_axi_awready; \
    assign m``s``_axi_awid = m_axi_awid[s]; \
    assign m``s``_axi_awaddr = m_axi_awaddr[s]; \
    assign m``s``_axi_awlen = m_axi_awlen[s]; \
    assign m``s``_axi_awsize = m_axi_awsize[s]; \
    assign m``s``_axi_awburst = m_axi_awburst[s]; \
    assign m``s``_axi_awlock = m_axi_awlock[s]; \
    assign m``s``_axi_awcache = m_axi_awcache[s]; \
    assign m``s``_axi_awprot = m_axi_awprot[s]; \
    assign m``s``_axi_awqos = m_axi_awqos[s]; \
    assign m``s``_axi_awregion = m_axi_awregion[s]; \
    assign m``s``_axi_wvalid = m_axi_wvalid[s]; \
    assign m_axi_wready[s] = m``s``_axi_wready; \
    assign m``s``_axi_wdata = m_axi_wdata[s]; \
    assign m``s``_axi_wstrb = m_axi_wstrb[s]; \
    assign m``s``_axi_wlast = m_axi_wlast[s]; \
    assign m_axi_bvalid[s] = m``s``_axi_bvalid; \
    assign m``s``_axi_bready = m_axi_bready[s]; \
    assign m_axi_bid[s] = m``s``_axi_bid; \
    assign m_axi_bresp[s] = m``s``_axi_bresp; \
    assign m``s``_axi_arvalid = m_axi_arvalid[s]; \
    assign m_axi_arready[s] = m``s``_axi_arready; \
    assign m``s``_axi_arid = m_axi_arid[s]; \
    assign m``s``_axi_araddr = m_axi_araddr[s]; \
    assign m``s``_axi_arlen = m_axi_arlen[s]; \
    assign m``s``_axi_arsize = m_axi_arsize[s]; \
    assign m``s``_axi_arburst = m_axi_arburst[s]; \
    assign m``s``_axi_arlock = m_axi_arlock[s]; \
    assign m``s``_axi_arcache = m_axi_arcache[s]; \
    assign m``s``_axi_arprot = m_axi_arprot[s]; \
    assign m``s``_axi_arqos = m_axi_arqos[s]; \
    assign m``s``_axi_arregion = m_axi_arregion[s]; \
    assign m_axi_rvalid[s] = m``s``_axi_rvalid; \
    assign m``s``_axi_rready = m_axi_rready[s]; \
    assign m_axi_rid[s] = m``s``_axi_rid; \
    assign m_axi_rdata[s] = m``s``_axi_rdata; \
    assign m_axi_rresp[s] = m``s``_axi_rresp; \
    assign m_axi_rlast[s] = m``s``_axi_rlast; \
  end else begin : g_no_mem``s \
    assign m``s``_axi_awvalid = 1'b0; \
    assign m``s``_axi_awid = '0; \
    assign m``s``_axi_awaddr = '0; \
    assign m``s``_axi_awlen = '0; \
    assign m``s``_axi_awsize = '0; \
    assign m``s``_axi_awburst = '0; \
    assign m``s``_axi_awlock = 1'b0; \
    assign m``s``_axi_awcache = '0; \
    assign m``s``_axi_awprot = '0; \
    assign m``s``_axi_awqos = '0; \
    assign m``s``_axi_awregion = '0; \
    assign m``s``_axi_wvalid = 1'b0; \
    assign m``s``_axi_wdata = '0; \
    assign m``s``_axi_wstrb = '0; \
    assign m``s``_axi_wlast = 1'b0; \
    assign m``s``_axi_bready = 1'b0; \
    assign m``s``_axi_arvalid = 1'b0; \
    assign m``s``_axi_arid = '0; \
    assign m``s``_axi_araddr = '0; \
    assign m``s``_axi_arlen = '0; \
    assign m``s``_axi_arsize = '0; \
    assign m``s``_axi_arburst = '0; \
    assign m``s``_axi_arlock = 1'b0; \
    assign m``s``_axi_arcache = '0; \
    assign m``s``_axi_arprot = '0; \
    assign m``s``_axi_arqos = '0; \
    assign m``s``_axi_arregion = '0; \
    assign m``s``_axi_rready = 1'b0; \
    logic unused_inputs; \
    assign unused_inputs = ^{m``s``_axi_awready, m``s``_axi_wready, m``s``_axi_bvalid, m``s``_axi_bid, \
                             m``s``_axi_bresp, m``s``_axi_arready, m``s``_axi_rvalid, m``s``_axi_rid, \
                             m``s``_axi_rdata, m``s``_axi_rresp, m``s``_axi_rlast}; \
  end

module bw_llc_tb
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

    `BW_TB_SLAVE_PORTS(0)
    `BW_TB_SLAVE_PORTS(1)
    `BW_TB_SLAVE_PORTS(2)
    `BW_TB_SLAVE_PORTS(3)

    `BW_TB_MEM_PORTS(0)
    `BW_TB_MEM_PORTS(1)
    `BW_TB_MEM_PORTS(2)
    `BW_TB_MEM_PORTS(3)
    `BW_TB_MEM_PORTS(4)
    `BW_TB_MEM_PORTS(5)
    `BW_TB_MEM_PORTS(6)
    `BW_TB_MEM_PORTS(7)

    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [3:0]  pstrb,
    input  logic [2:0]  pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    input logic [NUM_CORES-1:0][CNT_W-1:0] core_issued_count,

    output logic irq,

    output logic [NUM_WAYS-1:0] way_power_req,
    input  logic [NUM_WAYS-1:0] way_power_ack
);

  // Slave port vectors
  logic [NUM_PORTS-1:0]                  s_axi_awvalid;
  logic [NUM_PORTS-1:0]                  s_axi_awready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]    s_axi_awid;
  logic [NUM_PORTS-1:0][ADDR_W-1:0]      s_axi_awaddr;
  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]   s_axi_awlen;
  logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0]  s_axi_awsize;
  logic [NUM_PORTS-1:0][AXI_BURST_W-1:0] s_axi_awburst;
  logic [NUM_PORTS-1:0]                  s_axi_awlock;
  logic [NUM_PORTS-1:0][3:0]             s_axi_awcache;
  logic [NUM_PORTS-1:0][2:0]             s_axi_awprot;
  logic [NUM_PORTS-1:0][3:0]             s_axi_awqos;
  logic [NUM_PORTS-1:0][3:0]             s_axi_awregion;
  logic [NUM_PORTS-1:0][AXI_AWUSER_W-1:0] s_axi_awuser;
  logic [NUM_PORTS-1:0]                  s_axi_wvalid;
  logic [NUM_PORTS-1:0]                  s_axi_wready;
  logic [NUM_PORTS-1:0][DATA_W-1:0]      s_axi_wdata;
  logic [NUM_PORTS-1:0][STRB_W-1:0]      s_axi_wstrb;
  logic [NUM_PORTS-1:0]                  s_axi_wlast;
  logic [NUM_PORTS-1:0]                  s_axi_bvalid;
  logic [NUM_PORTS-1:0]                  s_axi_bready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]    s_axi_bid;
  logic [NUM_PORTS-1:0][AXI_RESP_W-1:0]  s_axi_bresp;
  logic [NUM_PORTS-1:0]                  s_axi_arvalid;
  logic [NUM_PORTS-1:0]                  s_axi_arready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]    s_axi_arid;
  logic [NUM_PORTS-1:0][ADDR_W-1:0]      s_axi_araddr;
  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]   s_axi_arlen;
  logic [NUM_PORTS-1:0][AXI_SIZE_W-1:0]  s_axi_arsize;
  logic [NUM_PORTS-1:0][AXI_BURST_W-1:0] s_axi_arburst;
  logic [NUM_PORTS-1:0]                  s_axi_arlock;
  logic [NUM_PORTS-1:0][3:0]             s_axi_arcache;
  logic [NUM_PORTS-1:0][2:0]             s_axi_arprot;
  logic [NUM_PORTS-1:0][3:0]             s_axi_arqos;
  logic [NUM_PORTS-1:0][3:0]             s_axi_arregion;
  logic [NUM_PORTS-1:0][AXI_ARUSER_W-1:0] s_axi_aruser;
  logic [NUM_PORTS-1:0]                  s_axi_rvalid;
  logic [NUM_PORTS-1:0]                  s_axi_rready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]    s_axi_rid;
  logic [NUM_PORTS-1:0][DATA_W-1:0]      s_axi_rdata;
  logic [NUM_PORTS-1:0][AXI_RESP_W-1:0]  s_axi_rresp;
  logic [NUM_PORTS-1:0]                  s_axi_rlast;

  // Memory port vectors
  logic [NUM_SLICES-1:0]                  m_axi_awvalid;
  logic [NUM_SLICES-1:0]                  m_axi_awready;
  logic [NUM_SLICES-1:0][MEM_ID_W-1:0]    m_axi_awid;
  logic [NUM_SLICES-1:0][ADDR_W-1:0]      m_axi_awaddr;
  logic [NUM_SLICES-1:0][AXI_LEN_W-1:0]   m_axi_awlen;
  logic [NUM_SLICES-1:0][AXI_SIZE_W-1:0]  m_axi_awsize;
  logic [NUM_SLICES-1:0][AXI_BURST_W-1:0] m_axi_awburst;
  logic [NUM_SLICES-1:0]                  m_axi_awlock;
  logic [NUM_SLICES-1:0][3:0]             m_axi_awcache;
  logic [NUM_SLICES-1:0][2:0]             m_axi_awprot;
  logic [NUM_SLICES-1:0][3:0]             m_axi_awqos;
  logic [NUM_SLICES-1:0][3:0]             m_axi_awregion;
  logic [NUM_SLICES-1:0]                  m_axi_wvalid;
  logic [NUM_SLICES-1:0]                  m_axi_wready;
  logic [NUM_SLICES-1:0][DATA_W-1:0]      m_axi_wdata;
  logic [NUM_SLICES-1:0][STRB_W-1:0]      m_axi_wstrb;
  logic [NUM_SLICES-1:0]                  m_axi_wlast;
  logic [NUM_SLICES-1:0]                  m_axi_bvalid;
  logic [NUM_SLICES-1:0]                  m_axi_bready;
  logic [NUM_SLICES-1:0][MEM_ID_W-1:0]    m_axi_bid;
  logic [NUM_SLICES-1:0][AXI_RESP_W-1:0]  m_axi_bresp;
  logic [NUM_SLICES-1:0]                  m_axi_arvalid;
  logic [NUM_SLICES-1:0]                  m_axi_arready;
  logic [NUM_SLICES-1:0][MEM_ID_W-1:0]    m_axi_arid;
  logic [NUM_SLICES-1:0][ADDR_W-1:0]      m_axi_araddr;
  logic [NUM_SLICES-1:0][AXI_LEN_W-1:0]   m_axi_arlen;
  logic [NUM_SLICES-1:0][AXI_SIZE_W-1:0]  m_axi_arsize;
  logic [NUM_SLICES-1:0][AXI_BURST_W-1:0] m_axi_arburst;
  logic [NUM_SLICES-1:0]                  m_axi_arlock;
  logic [NUM_SLICES-1:0][3:0]             m_axi_arcache;
  logic [NUM_SLICES-1:0][2:0]             m_axi_arprot;
  logic [NUM_SLICES-1:0][3:0]             m_axi_arqos;
  logic [NUM_SLICES-1:0][3:0]             m_axi_arregion;
  logic [NUM_SLICES-1:0]                  m_axi_rvalid;
  logic [NUM_SLICES-1:0]                  m_axi_rready;
  logic [NUM_SLICES-1:0][MEM_ID_W-1:0]    m_axi_rid;
  logic [NUM_SLICES-1:0][DATA_W-1:0]      m_axi_rdata;
  logic [NUM_SLICES-1:0][AXI_RESP_W-1:0]  m_axi_rresp;
  logic [NUM_SLICES-1:0]                  m_axi_rlast;

  // Flatten slave ports
  `BW_TB_SLAVE_CONNECT(0)
  `BW_TB_SLAVE_CONNECT(1)
  `BW_TB_SLAVE_CONNECT(2)
  `BW_TB_SLAVE_CONNECT(3)

  // Flatten memory ports, absent slices tied off
  `BW_TB_MEM_CONNECT(0)
  `BW_TB_MEM_CONNECT(1)
  `BW_TB_MEM_CONNECT(2)
  `BW_TB_MEM_CONNECT(3)
  `BW_TB_MEM_CONNECT(4)
  `BW_TB_MEM_CONNECT(5)
  `BW_TB_MEM_CONNECT(6)
  `BW_TB_MEM_CONNECT(7)

  // Handshake summaries for the monitors
  logic [5*NUM_PORTS-1:0] tb_s_fire;
  logic [5*NUM_SLICES-1:0] tb_m_fire;
  logic [NUM_SLICES-1:0] tb_commit_valid;
  commit_t [NUM_SLICES-1:0] tb_commit;

  assign tb_s_fire = {
    s_axi_bvalid & s_axi_bready,
    s_axi_rvalid & s_axi_rready,
    s_axi_wvalid & s_axi_wready,
    s_axi_awvalid & s_axi_awready,
    s_axi_arvalid & s_axi_arready
  };

  assign tb_m_fire = {
    m_axi_bvalid & m_axi_bready,
    m_axi_rvalid & m_axi_rready,
    m_axi_wvalid & m_axi_wready,
    m_axi_awvalid & m_axi_awready,
    m_axi_arvalid & m_axi_arready
  };

  // Threshold controller cases found by the testbench
  // The tests set a bit for one cycle when the ports, the commit records and the register writes
  // show the case, because it spans several controllers and the register block.
  logic [7:0] tb_thresh_mark = '0;

  c_tb_thresh_fill_in_slice_scope : cover property (@(posedge clk) tb_thresh_mark[0]);
  c_tb_thresh_fill_in_partition_scope : cover property (@(posedge clk) tb_thresh_mark[1]);
  c_tb_thresh_restart_end_in_e_minus_2 : cover property (@(posedge clk) tb_thresh_mark[2]);
  c_tb_thresh_restart_end_in_e_minus_1 : cover property (@(posedge clk) tb_thresh_mark[3]);
  c_tb_thresh_restart_end_in_e : cover property (@(posedge clk) tb_thresh_mark[4]);
  c_tb_thresh_restart_no_end_nearby : cover property (@(posedge clk) tb_thresh_mark[5]);
  c_tb_thresh_adjacent_period_ends : cover property (@(posedge clk) tb_thresh_mark[6]);
  c_tb_thresh_select_refused : cover property (@(posedge clk) tb_thresh_mark[7]);

  // Queue depth cases found by the testbench
  // The tests set a bit for one cycle when the memory port pins and the register writes show the case.
  logic [15:0] tb_qdepth_mark = '0;

  c_tb_qdepth_ar_with_aw : cover property (@(posedge clk) tb_qdepth_mark[0]);
  c_tb_qdepth_ar_with_last_r : cover property (@(posedge clk) tb_qdepth_mark[1]);
  c_tb_qdepth_ar_with_b : cover property (@(posedge clk) tb_qdepth_mark[2]);
  c_tb_qdepth_ar_with_other_slice_ar : cover property (@(posedge clk) tb_qdepth_mark[3]);
  c_tb_qdepth_discount_above_delta : cover property (@(posedge clk) tb_qdepth_mark[4]);
  c_tb_qdepth_largest_depth : cover property (@(posedge clk) tb_qdepth_mark[5]);
  c_tb_qdepth_weight_before_last_r : cover property (@(posedge clk) tb_qdepth_mark[6]);
  c_tb_qdepth_weight_on_last_r : cover property (@(posedge clk) tb_qdepth_mark[7]);
  c_tb_qdepth_weight_after_last_r : cover property (@(posedge clk) tb_qdepth_mark[8]);
  c_tb_qdepth_read_after_fill_hits : cover property (@(posedge clk) tb_qdepth_mark[9]);
  c_tb_qdepth_write_back_in_depth : cover property (@(posedge clk) tb_qdepth_mark[10]);
  c_tb_qdepth_dropped_response_then_miss : cover property (@(posedge clk) tb_qdepth_mark[11]);

  // Write-back case found by the testbench
  // The test sets the bit for one cycle when a read hit is answered while every other write-back
  // entry of its slice waits for its B, as the memory port shows it.
  logic tb_hazard_mark = 1'b0;

  c_tb_hit_while_fifteen_write_backs_wait : cover property (@(posedge clk) tb_hazard_mark);

  // Hold the block in reset until an edge has sampled rst_n low
  // The simulator starts clk and rst_n at random values and may take an edge at time 0, before cocotb
  // drives them, so the bound checkers would judge state that no reset has touched yet.
  logic reset_seen = 1'b0;
  logic block_rst_n;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  assign block_rst_n = rst_n && reset_seen;

`ifdef BW_TB_NETLIST
  // A synthesized netlist has no commit records and no parameters, so run with the scoreboard off
  assign tb_commit_valid = '0;
  assign tb_commit = '0;

  bw_llc u_llc (
`else
  // Collect commit records from every slice
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_commit
    assign tb_commit_valid[s] = u_llc.g_slice[s].u_slice.commit_valid;
    assign tb_commit[s] = u_llc.g_slice[s].u_slice.commit;
  end

  bw_llc #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_WAYS(NUM_WAYS),
      .NUM_SETS(NUM_SETS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS),
      .HIST_ENTRIES(HIST_ENTRIES)
  ) u_llc (
`endif
      .clk(clk),
      .rst_n(block_rst_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awregion(s_axi_awregion),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arregion(s_axi_arregion),
      .s_axi_aruser(s_axi_aruser),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awregion(m_axi_awregion),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arregion(m_axi_arregion),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .core_issued_count(core_issued_count),
      .irq(irq),
      .way_power_req(way_power_req),
      .way_power_ack(way_power_ack)
  );

endmodule

`undef BW_TB_SLAVE_PORTS
`undef BW_TB_MEM_PORTS
`undef BW_TB_SLAVE_CONNECT
`undef BW_TB_MEM_CONNECT
