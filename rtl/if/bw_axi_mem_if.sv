// AXI4 memory master channels of one slice

interface bw_axi_mem_if;
  import bw_pkg::*;

  logic awvalid;
  logic awready;
  logic [MEM_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [AXI_SIZE_W-1:0] awsize;
  logic [AXI_BURST_W-1:0] awburst;

  logic wvalid;
  logic wready;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic wlast;

  logic bvalid;
  logic bready;
  logic [MEM_ID_W-1:0] bid;
  logic [AXI_RESP_W-1:0] bresp;

  logic arvalid;
  logic arready;
  logic [MEM_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [AXI_SIZE_W-1:0] arsize;
  logic [AXI_BURST_W-1:0] arburst;

  logic rvalid;
  logic rready;
  logic [MEM_ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [AXI_RESP_W-1:0] rresp;
  logic rlast;

  modport master(
      output awvalid,
      input awready,
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output wvalid,
      input wready,
      output wdata,
      output wstrb,
      output wlast,
      input bvalid,
      output bready,
      input bid,
      input bresp,
      output arvalid,
      input arready,
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      input rvalid,
      output rready,
      input rid,
      input rdata,
      input rresp,
      input rlast
  );
  modport slave(
      input awvalid,
      output awready,
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      input wlast,
      output bvalid,
      input bready,
      output bid,
      output bresp,
      input arvalid,
      output arready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      output rvalid,
      input rready,
      output rid,
      output rdata,
      output rresp,
      output rlast
  );
endinterface
