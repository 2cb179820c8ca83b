// Tag pipeline back end, stages M E O

module bw_tag_pipe_back
  import bw_pkg::*;
  import bw_tag_pipe_pkg::*;
#(
    parameter  int unsigned NUM_WAYS = 16,
    parameter  int unsigned NUM_SETS = 2048,
    localparam int unsigned SET_W    = $clog2(NUM_SETS),
    localparam int unsigned WAY_IDX_W = $clog2(NUM_WAYS)
) (
    input logic clk,
    input logic rst_n,

    input  logic advance,
    output logic hold,

    // Stage D result
    input logic                      d_valid,
    input op_t                       d_op,
    input result_t                   d_res,
    input way_state_t [NUM_WAYS-1:0] d_row,

    // Ops ahead, for rechecks and forwarding
    output logic                      m_valid,
    output op_t                       m_op,
    output result_t                   m_res,
    output way_state_t [NUM_WAYS-1:0] m_row,
    output logic                      e_valid,
    output logic                      e_state_we,
    output logic       [   SET_W-1:0] e_set,
    output way_state_t [NUM_WAYS-1:0] e_row,
    output logic                      o_valid,
    output logic                      o_state_we,
    output way_state_t [NUM_WAYS-1:0] o_row,

    // State array write
    output logic                      state_write,
    output logic       [   SET_W-1:0] state_write_set,
    output way_state_t [NUM_WAYS-1:0] state_write_row,

    input cost_t fill_cost,

    bw_data_if.pipe data,
    bw_fb_if.pipe   fb,
    bw_wb_if.pipe   wb,

    // Output queues
    output logic [NUM_PORTS-1:0] rsp_push,
    output rsp_t [NUM_PORTS-1:0] rsp_data,
    input  logic [NUM_PORTS-1:0] rsp_space,

    output data_err_t data_err
);

  way_state_t [NUM_WAYS-1:0] m_row_q;
  logic [SET_W-1:0] m_set;
  op_t e_op;
  result_t e_res;
  line_data_t e_fill_data;
  word_mask_t e_fill_poison;
  op_t o_op;
  result_t o_res;
  logic [WORDS-1:0][WORD_CODE_W-1:0] o_code;
  line_data_t o_fill_data;
  word_mask_t o_fill_poison;
  line_data_t o_read_data;
  word_mask_t o_corrected;
  word_mask_t o_uncorrectable;
  logic [WORDS-1:0][WORD_CHECK_W-1:0] o_syndrome;
  line_data_t o_data;
  word_mask_t o_poison;
  logic [MAX_TARGETS-1:0] o_sent_q;

  // Stage M, data array, state write, fill buffer merge

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else if (advance) begin
      m_valid <= d_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      m_op <= d_op;
      m_res <= d_res;
      m_row_q <= d_row;
    end
  end

  assign m_set = m_op.line[SET_W-1:0];

  // Insert the fill cost from cost learning
  logic [WAY_IDX_W-1:0] m_way;
  assign m_way = m_res.way[WAY_IDX_W-1:0];

  always_comb begin
    m_row = m_row_q;
    if (m_res.fill_cost && 32'(m_way) < NUM_WAYS) begin
      m_row[m_way].cost = fill_cost;
    end
  end

  assign state_write = m_valid && advance && m_res.state_we;
  assign state_write_set = m_set;
  assign state_write_row = m_row;

  logic m_fill;
  logic m_self_fill;
  word_mask_t m_word_en;

  assign m_fill = m_op.kind == OP_FILL;
  assign m_self_fill = m_fill && m_op.fill.info.src == SRC_SELF;

  always_comb begin
    if (!m_fill) begin
      m_word_en = whole_words(m_op.req.mask);
    end else if (m_self_fill) begin
      m_word_en = touched_words(fb.rd_merged);
    end else begin
      m_word_en = '1;
    end
  end

  // Skip the array for a write with no whole word, such as one whose strobes are all low
  assign data.req = m_valid && advance && (m_res.data_read || (m_res.data_write && |m_word_en));
  assign data.write = m_res.data_write;
  assign data.set = 16'(m_set);
  assign data.way = m_res.way;
  assign data.word_en = m_word_en;
  assign data.wdata = m_fill ? fb.rd_data : m_op.req.data;
  assign data.wpoison = m_fill ? fb.rd_poison & m_word_en : '0;

  assign fb.rd_idx = m_res.mshr;
  assign fb.merge = m_valid && advance && m_res.fb_merge;
  assign fb.merge_idx = m_res.mshr;
  assign fb.merge_mask = m_op.req.mask;
  assign fb.merge_data = m_op.req.data;
  assign fb.merge_complete = m_res.merge_complete;

  // Stage E, fill buffer copy

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e_valid <= 1'b0;
    end else if (advance) begin
      e_valid <= m_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      e_op <= m_op;
      e_res <= m_res;
      e_set <= m_set;
      e_row <= m_row;
      e_fill_data <= fb.rd_data;
      e_fill_poison <= fb.rd_poison;
    end
  end
  assign e_state_we = e_res.state_we;

  // Stage O, data correction, self-fill line, responses and victim data

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_valid <= 1'b0;
    end else if (advance) begin
      o_valid <= e_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      o_op <= e_op;
      o_res <= e_res;
      o_row <= e_row;
      o_code <= data.rcode;
      o_fill_data <= e_fill_data;
      o_fill_poison <= e_fill_poison;
    end
  end
  assign o_state_we = o_res.state_we;

  // Decode and correct the read
  for (genvar word = 0; word < WORDS; word++) begin : g_decode
    bw_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .data(o_code[word][WORD_W-1:0]),
        .check(o_code[word][WORD_CODE_W-1:WORD_W]),
        .data_out(o_read_data[word*WORD_W+:WORD_W]),
        .syndrome(o_syndrome[word]),
        .single(o_corrected[word]),
        .double(o_uncorrectable[word])
    );
  end

  assign o_data = o_op.kind == OP_FILL ? o_fill_data : o_read_data;
  assign o_poison = o_op.kind == OP_FILL ? o_fill_poison : o_uncorrectable;

  // Write the corrected line of a self-fill outside the merged bytes
  assign fb.line_wr = o_valid && advance && o_res.outcome == OUT_SELF_FILL;
  assign fb.line_idx = o_res.mshr;
  assign fb.line_data = o_read_data;
  assign fb.line_poison = o_uncorrectable;

  // Report every word of a line read, logging the lowest uncorrectable word
  logic [WORD_IDX_W-1:0] error_word;
  always_comb begin
    error_word = '0;
    for (int w = WORDS - 1; w >= 0; w--) begin
      if (o_uncorrectable[w]) begin
        error_word = WORD_IDX_W'(w);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_err <= '0;
    end else begin
      data_err <= '0;
      if (o_valid && advance && o_res.data_read) begin
        data_err.corrected <= o_corrected;
        data_err.uncorrectable <= o_uncorrectable;
        data_err.set <= 16'(o_op.line[SET_W-1:0]);
        data_err.way <= o_res.way;
        data_err.word <= error_word;
        data_err.syndrome <= o_syndrome[error_word];
      end
    end
  end

  // Send answers, one per port per cycle
  logic [MAX_TARGETS-1:0] unsent;
  logic [MAX_TARGETS-1:0] sent_now;
  logic blocked;

  always_comb begin
    rsp_push = '0;
    rsp_data = '0;
    sent_now = '0;
    blocked  = 1'b0;
    unsent   = '0;
    if (o_op.kind == OP_FILL) begin
      unsent = o_res.target_valid & ~o_sent_q;
      for (int i = 0; i < MAX_TARGETS; i++) begin
        sent_now[i] = unsent[i] && rsp_space[o_res.targets[i].tag.port];
        for (int j = 0; j < i; j++) begin
          if (unsent[j] && o_res.targets[j].tag.port == o_res.targets[i].tag.port) begin
            sent_now[i] = 1'b0;
          end
        end
      end
      for (int i = 0; i < MAX_TARGETS; i++) begin
        if (sent_now[i]) begin
          rsp_push[o_res.targets[i].tag.port] = o_valid;
          rsp_data[o_res.targets[i].tag.port] = '{
              tag: o_res.targets[i].tag,
              err: |(o_poison & o_res.targets[i].words),
              data: o_data
          };
        end
      end
      blocked = |(unsent & ~sent_now);
    end else if (o_res.answer) begin
      rsp_push[o_op.req.tag.port] = o_valid && rsp_space[o_op.req.tag.port];
      rsp_data[o_op.req.tag.port] = '{
          tag: o_op.req.tag,
          err: o_op.kind == OP_READ && |(o_poison & touched_words(o_op.req.mask)),
          data: o_data
      };
      blocked = !rsp_space[o_op.req.tag.port];
    end
  end

  assign hold = o_valid && blocked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_sent_q <= '0;
    end else if (advance) begin
      o_sent_q <= '0;
    end else if (o_valid) begin
      o_sent_q <= o_sent_q | sent_now;
    end
  end

  // Fields that stage O does not need
  logic unused_o;
  assign unused_o = ^{o_op.line[LINE_ADDR_W-1:SET_W], o_op.fill, o_op.rq_idx, o_op.replay,
                      o_op.set_walk, o_res.src, o_res.mshr_alloc, o_res.evict, o_res.fill_cost,
                      o_res.data_write, o_res.fb_merge, o_res.merge_complete};

  // Victim data to the write-back buffer
  assign wb.data_valid = o_valid && advance && o_res.evict_dirty;
  assign wb.data_entry = o_res.wb_entry;
  assign wb.data = o_data;
  assign wb.poison = o_poison;

endmodule
