// Slice unit testbench top

module tb_slice
  import bw_pkg::*;
#(
    parameter int unsigned NUM_WAYS  = 16,
    parameter int unsigned NUM_SETS  = 64,
    parameter int unsigned NUM_MSHRS = 48,
    parameter int unsigned NUM_PARTS = 16
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic [MAX_PARTS-1:0][MAX_WAYS-1:0] way_mask,
    input logic [NUM_REQUESTERS-1:0][PART_W-1:0] part_map,
    input logic [1:0] mode,
    input count_t [NUM_CORES-1:0] issued,
    input way_power_t way_power,

    // Requests, one packed req_t per port
    input  logic [NUM_PORTS-1:0] req_valid,
    output logic [NUM_PORTS-1:0] req_ready,
    input  req_t [NUM_PORTS-1:0] req_bits,

    // Answers, one packed rsp_t per port
    output logic [NUM_PORTS-1:0] rsp_valid,
    input  logic [NUM_PORTS-1:0] rsp_ready,
    output rsp_t [NUM_PORTS-1:0] rsp_bits,

    // Maintenance ops, packed maint_cfg_t and maint_req_t
    input  logic maint_valid,
    output logic maint_ready,
    input  maint_cfg_t maint_cfg,
    input  maint_req_t maint_req,
    output logic maint_done,
    output logic maint_again,
    output line_addr_t maint_done_line,
    output logic [WB_ENTRIES-1:0] maint_wb_busy,

    // Memory
    output logic m_awvalid,
    input logic m_awready,
    output logic [MEM_ID_W-1:0] m_awid,
    output logic [ADDR_W-1:0] m_awaddr,
    output logic [AXI_LEN_W-1:0] m_awlen,
    output logic m_wvalid,
    input logic m_wready,
    output logic [DATA_W-1:0] m_wdata,
    output logic [STRB_W-1:0] m_wstrb,
    output logic m_wlast,
    input logic m_bvalid,
    output logic m_bready,
    input logic [MEM_ID_W-1:0] m_bid,
    input logic [AXI_RESP_W-1:0] m_bresp,
    output logic m_arvalid,
    input logic m_arready,
    output logic [MEM_ID_W-1:0] m_arid,
    output logic [ADDR_W-1:0] m_araddr,
    output logic [AXI_LEN_W-1:0] m_arlen,
    input logic m_rvalid,
    output logic m_rready,
    input logic [MEM_ID_W-1:0] m_rid,
    input logic [DATA_W-1:0] m_rdata,
    input logic [AXI_RESP_W-1:0] m_rresp,
    input logic m_rlast,

    // Observation
    output logic init_done,
    output logic commit_valid,
    output commit_t commit,
    output logic hold,
    output logic [MSHR_W:0] mshr_free,
    output logic state_write,
    output logic [$clog2(NUM_SETS)-1:0] state_write_set,
    output logic [NUM_WAYS*9-1:0] state_write_row,
    output wb_err_t wb_err,
    output mem_stray_t stray,
    output slice_evt_t evt,
    output logic [LFSR_W-1:0] lfsr,
    output tag_err_t tag_err,
    output data_err_t data_err
);

  cfg_t cfg;
  slice_status_t status;

  bw_req_if req[NUM_PORTS] ();
  bw_rsp_if rsp[NUM_PORTS] ();
  bw_axi_mem_if mem ();

  // Fixed configuration at register reset values
  always_comb begin
    cfg = '0;
    cfg.mode = policy_mode_e'(mode);
    cfg.thresh_init = THRESH_RESET;
    cfg.thresh_lo = THRESH_LO_RESET;
    cfg.thresh_hi = THRESH_HI_RESET;
    cfg.band_lo = BAND_LO_RESET;
    cfg.band_hi = BAND_HI_RESET;
    cfg.period_log2 = PERIOD_LOG2_RESET;
    cfg.tolerance = TOLERANCE_RESET;
    cfg.way_mask = way_mask;
    cfg.part_map = part_map;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign req[p].valid = req_valid[p];
    assign req[p].slice = '0;
    assign req[p].req   = req_bits[p];
    assign req_ready[p] = req[p].ready;
    assign rsp_valid[p] = rsp[p].valid;
    assign rsp_bits[p]  = rsp[p].rsp;
    assign rsp[p].ready = rsp_ready[p];
  end

  // Maintenance port
  bw_maint_if maint ();
  assign maint.cfg = maint_cfg;
  assign maint.valid = maint_valid;
  assign maint.req = maint_req;
  assign maint_ready = maint.ready;
  assign maint_done = maint.done;
  assign maint_again = maint.again;
  assign maint_done_line = maint.done_line;
  assign maint_wb_busy = maint.wb_busy;

  bw_slice #(
      .SLICE_INDEX(0),
      .NUM_SLICES(1),
      .NUM_WAYS(NUM_WAYS),
      .NUM_SETS(NUM_SETS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS),
      .HIST_ENTRIES(4096)
  ) u_slice (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .issued(issued),
      .req(req),
      .rsp(rsp),
      .mem(mem),
      .maint(maint),
      .way_power(way_power),
      .status(status),
      .evt(evt),
      .tag_err(tag_err),
      .data_err(data_err),
      .wb_err(wb_err),
      .stray(stray)
  );

  // Memory port
  assign m_awvalid = mem.awvalid;
  assign mem.awready = m_awready;
  assign m_awid = mem.awid;
  assign m_awaddr = mem.awaddr;
  assign m_awlen = mem.awlen;
  assign m_wvalid = mem.wvalid;
  assign mem.wready = m_wready;
  assign m_wdata = mem.wdata;
  assign m_wstrb = mem.wstrb;
  assign m_wlast = mem.wlast;
  assign mem.bvalid = m_bvalid;
  assign m_bready = mem.bready;
  assign mem.bid = m_bid;
  assign mem.bresp = m_bresp;
  assign m_arvalid = mem.arvalid;
  assign mem.arready = m_arready;
  assign m_arid = mem.arid;
  assign m_araddr = mem.araddr;
  assign m_arlen = mem.arlen;
  assign mem.rvalid = m_rvalid;
  assign m_rready = mem.rready;
  assign mem.rid = m_rid;
  assign mem.rdata = m_rdata;
  assign mem.rresp = m_rresp;
  assign mem.rlast = m_rlast;

  assign init_done = status.init_done;
  assign commit_valid = u_slice.commit_valid;
  assign commit = u_slice.commit;
  assign hold = u_slice.u_pipe.hold;
  assign mshr_free = u_slice.u_pipe.mshr_free;
  assign state_write = u_slice.u_pipe.state_write;
  assign state_write_set = u_slice.u_pipe.state_write_set;
  assign state_write_row = u_slice.u_pipe.state_write_row;
  assign lfsr = u_slice.repl_lfsr;

endmodule
