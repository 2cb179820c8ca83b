// Slave port ingress

module bw_ingress
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    bw_axi_slave_if.ingress axi,
    input count_t [NUM_CORES-1:0] issued,
    input logic [NUM_REQUESTERS-1:0][PART_W-1:0] part_map,
    input logic stash_en,
    bw_rob_alloc_if.ingress rob,
    bw_req_if.src req
);

  line_addr_t ar_line;
  logic [SLICE_W-1:0] ar_slice;
  logic [OFFSET_W-1:0] ar_offset;
  logic ar_err;
  byte_mask_t ar_mask;
  req_t read_req;
  logic [SEQ_W-1:0] read_seq_q;

  logic write_done;
  rob_info_t write_info;
  line_addr_t write_line;
  logic [SLICE_W-1:0] write_slice;
  byte_mask_t write_mask;
  line_data_t write_data;
  logic [AXI_ARUSER_W-1:0] write_user;
  logic write_stash;
  cost_t write_stash_cost;
  logic [PART_W-1:0] write_part;
  logic [SEQ_W-1:0] write_seq;
  req_t write_req;

  logic slot_free;
  logic read_want;
  logic write_want;
  logic write_error;
  logic write_grant;
  logic write_take;
  logic ar_fire;
  logic prefer_write_q;
  logic req_valid_q;
  logic [SLICE_W-1:0] req_slice_q;
  req_t req_q;
  logic unused_wlast;

  // Decode the read burst
  bw_burst_decode #(
      .NUM_SLICES(NUM_SLICES)
  ) u_ar_decode (
      .addr(axi.araddr),
      .len(axi.arlen),
      .size(axi.arsize),
      .burst(axi.arburst),
      .line(ar_line),
      .slice(ar_slice),
      .offset(ar_offset),
      .err(ar_err),
      .mask(ar_mask)
  );

  // Collect write bursts into lines
  bw_wr_collect #(
      .NUM_SLICES(NUM_SLICES)
  ) u_collect (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .awvalid(axi.awvalid),
      .awready(axi.awready),
      .awid(axi.awid),
      .awaddr(axi.awaddr),
      .awlen(axi.awlen),
      .awsize(axi.awsize),
      .awburst(axi.awburst),
      .awuser(axi.awuser),
      .wvalid(axi.wvalid),
      .wready(axi.wready),
      .wdata(axi.wdata),
      .wstrb(axi.wstrb),
      .part_map(part_map),
      .stash_en(stash_en),
      .done(write_done),
      .info(write_info),
      .line(write_line),
      .slice(write_slice),
      .mask(write_mask),
      .data(write_data),
      .user(write_user),
      .stash(write_stash),
      .stash_cost(write_stash_cost),
      .part(write_part),
      .seq(write_seq),
      .take(write_take)
  );

  // Beats are counted against AWLEN, so WLAST is only compared by the bound checker.
  assign unused_wlast = axi.wlast;

  // Share the request register between reads and writes, alternating under contention
  assign slot_free = !req_valid_q || req.ready;
  assign read_want = axi.arvalid && enable && rob.rd_avail;
  assign write_want = write_done && !write_info.err && rob.wr_avail;
  assign write_error = write_done && write_info.err && rob.wr_avail;

  assign axi.arready = rst_n && enable && rob.rd_avail && slot_free
      && !(write_want && prefer_write_q);
  assign ar_fire = axi.arvalid && axi.arready;
  assign write_grant = write_want && slot_free && !(read_want && !prefer_write_q);
  assign write_take = write_grant || write_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_write_q <= 1'b0;
    end else if (ar_fire) begin
      prefer_write_q <= 1'b1;
    end else if (write_grant) begin
      prefer_write_q <= 1'b0;
    end
  end

  // A write takes its entry when its last beat is in, so that an unsupported write is never
  // answered before its data.
  assign rob.rd_alloc = ar_fire;
  assign rob.rd_info = '{
          id: axi.arid,
          offset: ar_offset,
          len: axi.arlen,
          size: axi.arsize,
          burst: axi.arburst,
          err: ar_err
      };
  assign rob.wr_alloc = write_take;
  assign rob.wr_info = write_info;

  // Count accepted read bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_seq_q <= '0;
    end else if (ar_fire) begin
      read_seq_q <= read_seq_q + SEQ_W'(1);
    end
  end

  // Build both request candidates
  always_comb begin
    read_req = '0;
    read_req.write = 1'b0;
    read_req.line = ar_line;
    read_req.mask = ar_mask;
    read_req.requester = axi.aruser[REQ_W-1:0];
    read_req.io = axi.aruser[USER_IO_BIT];
    read_req.part = part_map[axi.aruser];
    read_req.snapshot = axi.aruser[USER_IO_BIT] ? '0 : issued[axi.aruser[REQ_W-1:0]];
    read_req.tag = '{port: PORT_W'(PORT_INDEX), write: 1'b0, entry: rob.rd_entry};
    read_req.seq = read_seq_q;
  end

  always_comb begin
    write_req = '0;
    write_req.write = 1'b1;
    write_req.line = write_line;
    write_req.mask = write_mask;
    write_req.data = write_data;
    write_req.requester = write_user[REQ_W-1:0];
    write_req.io = write_user[USER_IO_BIT];
    write_req.stash = write_stash;
    write_req.stash_cost = write_stash_cost;
    write_req.part = write_part;
    write_req.tag = '{port: PORT_W'(PORT_INDEX), write: 1'b1, entry: rob.wr_entry};
    write_req.seq = write_seq;
  end

  // Register the request, leaving out unsupported bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_slice_q <= '0;
    end else if (ar_fire && !ar_err) begin
      req_valid_q <= 1'b1;
      req_slice_q <= ar_slice;
    end else if (write_grant) begin
      req_valid_q <= 1'b1;
      req_slice_q <= write_slice;
    end else if (req.ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire && !ar_err) begin
      req_q <= read_req;
    end else if (write_grant) begin
      req_q <= write_req;
    end
  end

  assign req.valid = req_valid_q;
  assign req.slice = req_slice_q;
  assign req.req   = req_q;

endmodule
