// AXI4 slave port channels as seen by ingress and the response unit

interface bw_axi_slave_if;
  import bw_pkg::*;

  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [AXI_SIZE_W-1:0] awsize;
  logic [AXI_BURST_W-1:0] awburst;
  logic [AXI_AWUSER_W-1:0] awuser;

  logic wvalid;
  logic wready;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic wlast;

  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [AXI_RESP_W-1:0] bresp;

  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [AXI_SIZE_W-1:0] arsize;
  logic [AXI_BURST_W-1:0] arburst;
  logic [AXI_ARUSER_W-1:0] aruser;

  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [AXI_RESP_W-1:0] rresp;
  logic rlast;

  modport ingress(
      input awvalid,
      output awready,
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awuser,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      input wlast,
      input arvalid,
      output arready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input aruser
  );
  modport resp(
      output bvalid,
      input bready,
      output bid,
      output bresp,
      output rvalid,
      input rready,
      output rid,
      output rdata,
      output rresp,
      output rlast
  );
endinterface
