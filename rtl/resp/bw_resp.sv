// Slave port response unit

module bw_resp
  import bw_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    bw_axi_slave_if.resp axi,
    bw_rob_alloc_if.resp rob,
    bw_rsp_if.dst rsp
);

  localparam int unsigned RD_INDEX_W = $clog2(RD_ROB_ENTRIES);
  localparam int unsigned HALF_W = LINE_W / 2;

  logic read_arrive;
  logic write_arrive;
  logic [ROB_W-1:0] arrive_entry;

  logic rd_head;
  rob_info_t rd_arrive_info;
  logic rd_select_valid;
  logic [ROB_W-1:0] rd_select_entry;
  rob_info_t unused_rd_select_info;
  rob_info_t unused_wr_held_info;
  logic rd_take;
  logic bypass;

  logic wr_select_valid;
  logic [ROB_W-1:0] unused_wr_select_entry;
  rob_info_t wr_select_info;
  logic unused_wr_head;
  rob_info_t unused_wr_info;
  logic b_take;
  logic unused_wr_fields;
  logic unused_port;

  line_data_t ram_data;
  logic stage_valid_q;
  logic [ROB_W-1:0] stage_entry_q;
  rob_info_t stage_info;
  logic stage_load;

  logic cur_valid_q;
  logic cur_free;
  logic cur_load;
  logic cur_last;
  rob_info_t load_info;
  line_data_t load_line;
  line_data_t cur_line_q;
  logic [AXI_ID_W-1:0] cur_id_q;
  logic [OFFSET_W-1:0] cur_offset_q;
  logic [OFFSET_W-1:0] cur_size_low_q;
  logic [OFFSET_W-1:0] cur_wrap_low_q;
  logic [AXI_LEN_W-1:0] cur_beat_q;
  logic [AXI_LEN_W-1:0] cur_len_q;
  logic cur_err_q;
  logic [OFFSET_W-1:0] load_size_low;
  logic [OFFSET_W-1:0] load_wrap_low;
  logic [OFFSET_W-1:0] next_offset;

  logic bvalid_q;
  logic [AXI_ID_W-1:0] bid_q;
  logic berr_q;

  // Ignore the port field, which only routes answers to this unit
  assign unused_port = ^{rsp.rsp.tag.port, PORT_W'(PORT_INDEX)};

  // Take every answer at once, because the reorder RAM has its own write port
  assign rsp.ready = 1'b1;
  assign read_arrive = rsp.valid && !rsp.rsp.tag.write;
  assign write_arrive = rsp.valid && rsp.rsp.tag.write;
  assign arrive_entry = rsp.rsp.tag.entry;

  // Read entries
  bw_rob_order #(
      .ENTRIES(RD_ROB_ENTRIES)
  ) u_rd_order (
      .clk(clk),
      .rst_n(rst_n),
      .avail(rob.rd_avail),
      .entry(rob.rd_entry),
      .alloc(rob.rd_alloc),
      .alloc_info(rob.rd_info),
      .complete(read_arrive && !bypass),
      .complete_entry(arrive_entry),
      .complete_err(rsp.rsp.err),
      .query_entry(arrive_entry),
      .query_head(rd_head),
      .query_info(rd_arrive_info),
      .bypass(bypass),
      .select_valid(rd_select_valid),
      .select_entry(rd_select_entry),
      .select_info(unused_rd_select_info),
      .take(rd_take),
      .held(stage_valid_q),
      .held_entry(stage_entry_q),
      .held_info(stage_info)
  );

  // Write entries
  bw_rob_order #(
      .ENTRIES(WR_ROB_ENTRIES)
  ) u_wr_order (
      .clk(clk),
      .rst_n(rst_n),
      .avail(rob.wr_avail),
      .entry(rob.wr_entry),
      .alloc(rob.wr_alloc),
      .alloc_info(rob.wr_info),
      .complete(write_arrive),
      .complete_entry(arrive_entry),
      .complete_err(rsp.rsp.err),
      .query_entry(arrive_entry),
      .query_head(unused_wr_head),
      .query_info(unused_wr_info),
      .bypass(1'b0),
      .select_valid(wr_select_valid),
      .select_entry(unused_wr_select_entry),
      .select_info(wr_select_info),
      .take(b_take),
      .held(1'b0),
      .held_entry('0),
      .held_info(unused_wr_held_info)
  );

  // Read data waiting for its turn
  bw_ram_1r1w #(
      .DEPTH (RD_ROB_ENTRIES),
      .WIDTH (LINE_W),
      .GROUPS(1)
  ) u_rd_data (
      .clk(clk),
      .rd_en(rd_take),
      .rd_addr(rd_select_entry[RD_INDEX_W-1:0]),
      .rd_data(ram_data),
      .wr_en(read_arrive && !bypass),
      .wr_mask(1'b1),
      .wr_addr(arrive_entry[RD_INDEX_W-1:0]),
      .wr_data(rsp.rsp.data)
  );

  // Decide what enters the R register this cycle
  // An arriving line bypasses the RAM only while the RAM stage is empty, so that a same-ID
  // predecessor held there always leaves first.
  assign cur_last = cur_beat_q == cur_len_q;
  assign cur_free = !cur_valid_q || (axi.rready && cur_last);
  assign stage_load = stage_valid_q && cur_free;
  assign bypass = read_arrive && rd_head && cur_free && !stage_valid_q;
  assign cur_load = stage_load || bypass;
  assign rd_take = rd_select_valid && (!stage_valid_q || stage_load);

  // Hold the burst record while its line is read from the RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (rd_take) begin
      stage_valid_q <= 1'b1;
    end else if (stage_load) begin
      stage_valid_q <= 1'b0;
    end
  end

  // Read the record of the staged entry a cycle after its select, which keeps the entry from
  // being offered again until it leaves the stage
  always_ff @(posedge clk) begin
    if (rd_take) begin
      stage_entry_q <= rd_select_entry;
    end
  end

  // Load a burst from the RAM stage or straight from the crossbar
  always_comb begin
    if (stage_valid_q) begin
      load_info = stage_info;
      load_line = ram_data;
    end else begin
      load_info = rd_arrive_info;
      load_info.err = rd_arrive_info.err | rsp.rsp.err;
      load_line = rsp.rsp.data;
    end
    if (load_info.err) begin
      load_line = '0;
    end
  end

  assign load_size_low = OFFSET_W'((32'd1 << load_info.size) - 1);
  assign load_wrap_low = load_info.burst == BURST_WRAP
      ? OFFSET_W'(((32'd1 + 32'(load_info.len)) << load_info.size) - 1) : '1;

  // Step the beat address inside the line
  assign next_offset = (cur_offset_q & ~cur_wrap_low_q)
      | (((cur_offset_q & ~cur_size_low_q) + cur_size_low_q + OFFSET_W'(1)) & cur_wrap_low_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_beat_q  <= '0;
      cur_len_q   <= '0;
      cur_id_q    <= '0;
      cur_err_q   <= 1'b0;
    end else if (cur_load) begin
      cur_valid_q <= 1'b1;
      cur_beat_q  <= '0;
      cur_len_q   <= load_info.len;
      cur_id_q    <= load_info.id;
      cur_err_q   <= load_info.err;
    end else if (cur_valid_q && axi.rready) begin
      cur_valid_q <= !cur_last;
      cur_beat_q  <= cur_beat_q + AXI_LEN_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (cur_load) begin
      cur_line_q <= load_line;
      cur_offset_q <= load_info.offset;
      cur_size_low_q <= load_size_low;
      cur_wrap_low_q <= load_wrap_low;
    end else if (cur_valid_q && axi.rready) begin
      cur_offset_q <= next_offset;
    end
  end

  // Drive the 32-byte half of the line that holds the beat address
  assign axi.rvalid = cur_valid_q;
  assign axi.rid = cur_id_q;
  assign axi.rdata = cur_offset_q[OFFSET_W-1] ? cur_line_q[LINE_W-1:HALF_W]
      : cur_line_q[HALF_W-1:0];
  assign axi.rresp = cur_err_q ? RESP_SLVERR : RESP_OKAY;
  assign axi.rlast = cur_last;

  // Write responses
  assign b_take = wr_select_valid && (!bvalid_q || axi.bready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bid_q <= '0;
      berr_q <= 1'b0;
    end else if (b_take) begin
      bvalid_q <= 1'b1;
      bid_q <= wr_select_info.id;
      berr_q <= wr_select_info.err;
    end else if (axi.bready) begin
      bvalid_q <= 1'b0;
    end
  end

  assign unused_wr_fields = ^{wr_select_info.offset, wr_select_info.len, wr_select_info.size,
      wr_select_info.burst, unused_rd_select_info, unused_wr_held_info};

  assign axi.bvalid = bvalid_q;
  assign axi.bid = bid_q;
  assign axi.bresp = berr_q ? RESP_SLVERR : RESP_OKAY;

endmodule
