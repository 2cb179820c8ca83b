// Error log

module bw_regs_errlog
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  data_err_t [NUM_SLICES-1:0] data_err,
    input  tag_err_t  [NUM_SLICES-1:0] tag_err,
    input  wb_err_t   [NUM_SLICES-1:0] wb_err,
    input  mem_stray_t [NUM_SLICES-1:0] stray,
    input  logic                       clear_corrected,
    input  logic                       clear_uncorrectable,
    input  logic                       clear_tag_corrected,
    input  logic                       clear_tag_uncorrectable,
    input  logic      [          31:0] status_clear,
    input  logic      [          31:0] tag_status_clear,
    input  logic                       clear_stray,
    input  logic      [          31:0] stray_status_clear,
    output logic      [          31:0] corrected_count,
    output logic      [          31:0] uncorrectable_count,
    output logic      [          31:0] first_location,
    output logic      [          31:0] first_syndrome,
    output logic      [          31:0] status,
    output logic      [          31:0] wb_address_lo,
    output logic      [          31:0] wb_address_hi,
    output logic      [          31:0] tag_corrected_count,
    output logic      [          31:0] tag_uncorrectable_count,
    output logic      [          31:0] tag_first_location,
    output logic      [          31:0] tag_first_syndrome,
    output logic      [          31:0] tag_status,
    output logic      [          31:0] stray_count,
    output logic      [          31:0] stray_first,
    output logic      [          31:0] stray_status,
    output logic                       uncorrectable_event,
    output logic                       tag_event,
    output logic                       wb_event,
    output logic                       stray_event
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned INC_W = $clog2(NUM_SLICES * WORDS + 1);
  localparam int unsigned STATUS_UNCORR_VALID = 0;
  localparam int unsigned STATUS_UNCORR_OVERFLOW = 1;
  localparam int unsigned STATUS_WB_VALID = 8;
  localparam int unsigned STATUS_WB_OVERFLOW = 9;
  localparam int unsigned STATUS_WB_POISON = 10;
  localparam int unsigned STATUS_WB_RESP = 11;
  localparam int unsigned STATUS_TAG_VALID = 0;
  localparam int unsigned STATUS_TAG_OVERFLOW = 1;
  localparam int unsigned LOC_SET = 0;
  localparam int unsigned LOC_WAY = 16;
  localparam int unsigned LOC_WORD = 20;
  localparam int unsigned LOC_SLICE = 24;
  localparam int unsigned LOC_DIRTY = 28;
  localparam int unsigned STATUS_STRAY_VALID = 0;
  localparam int unsigned STATUS_STRAY_OVERFLOW = 1;
  localparam int unsigned STRAY_ID = 0;
  localparam int unsigned STRAY_CHANNEL = 8;
  localparam int unsigned STRAY_SLICE = 12;

  typedef logic [INC_W-1:0] increment_t;

  // Register reports at the block edge
  data_err_t [NUM_SLICES-1:0] data_q;
  tag_err_t [NUM_SLICES-1:0] tag_q;
  wb_err_t [NUM_SLICES-1:0] wb_q;
  mem_stray_t [NUM_SLICES-1:0] stray_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_q <= '0;
      tag_q  <= '0;
      wb_q   <= '0;
      stray_q <= '0;
    end else begin
      data_q <= data_err;
      tag_q  <= tag_err;
      wb_q   <= wb_err;
      stray_q <= stray;
    end
  end

  // Count every report and pick the lowest reporting slice
  increment_t corrected_seen;
  increment_t uncorrectable_seen;
  increment_t tag_corrected_seen;
  increment_t tag_uncorrectable_seen;
  increment_t wb_seen;
  logic [SLICE_W-1:0] data_slice;
  logic [ERR_SET_W-1:0] data_set;
  logic [WAY_W-1:0] data_way;
  logic [WORD_IDX_W-1:0] data_word;
  logic [WORD_CHECK_W-1:0] data_syndrome;
  logic [SLICE_W-1:0] tag_slice;
  logic [ERR_SET_W-1:0] tag_set;
  logic [WAY_W-1:0] tag_way;
  logic tag_dirty;
  logic [WORD_CHECK_W-1:0] tag_syndrome;
  line_addr_t wb_line;
  logic wb_poison;
  logic wb_resp;
  increment_t stray_seen;
  logic [SLICE_W-1:0] stray_slice;
  logic stray_channel;
  logic [MEM_ID_W-1:0] stray_id;

  always_comb begin
    corrected_seen = '0;
    uncorrectable_seen = '0;
    tag_corrected_seen = '0;
    tag_uncorrectable_seen = '0;
    wb_seen = '0;
    data_slice = '0;
    data_set = '0;
    data_way = '0;
    data_word = '0;
    data_syndrome = '0;
    tag_slice = '0;
    tag_set = '0;
    tag_way = '0;
    tag_dirty = 1'b0;
    tag_syndrome = '0;
    wb_line = '0;
    wb_poison = 1'b0;
    wb_resp = 1'b0;
    stray_seen = '0;
    stray_slice = '0;
    stray_channel = 1'b0;
    stray_id = '0;
    for (int s = NUM_SLICES - 1; s >= 0; s--) begin
      corrected_seen += increment_t'($countones(data_q[s].corrected));
      uncorrectable_seen += increment_t'($countones(data_q[s].uncorrectable));
      tag_corrected_seen += increment_t'(tag_q[s].corrected);
      tag_uncorrectable_seen += increment_t'(tag_q[s].uncorrectable);
      wb_seen += increment_t'(wb_q[s].valid);
      if (data_q[s].uncorrectable != '0) begin
        data_slice = SLICE_W'(s);
        data_set = data_q[s].set;
        data_way = data_q[s].way;
        data_word = data_q[s].word;
        data_syndrome = data_q[s].syndrome;
      end
      if (tag_q[s].uncorrectable) begin
        tag_slice = SLICE_W'(s);
        tag_set = tag_q[s].set;
        tag_way = tag_q[s].way;
        tag_dirty = tag_q[s].dirty;
        tag_syndrome = tag_q[s].syndrome;
      end
      if (wb_q[s].valid) begin
        wb_line   = wb_q[s].line;
        wb_poison = wb_q[s].poison;
        wb_resp   = wb_q[s].resp_err;
      end
      stray_seen += increment_t'(stray_q[s].r_valid) + increment_t'(stray_q[s].b_valid);
      if (stray_q[s].b_valid) begin
        stray_slice = SLICE_W'(s);
        stray_channel = 1'b1;
        stray_id = stray_q[s].b_id;
      end
      if (stray_q[s].r_valid) begin
        stray_slice = SLICE_W'(s);
        stray_channel = 1'b0;
        stray_id = stray_q[s].r_id;
      end
    end
  end

  // Hold increments for the adder stage
  increment_t corrected_inc_q;
  increment_t uncorrectable_inc_q;
  increment_t tag_corrected_inc_q;
  increment_t tag_uncorrectable_inc_q;
  increment_t stray_inc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_inc_q <= '0;
      uncorrectable_inc_q <= '0;
      tag_corrected_inc_q <= '0;
      tag_uncorrectable_inc_q <= '0;
      stray_inc_q <= '0;
    end else begin
      corrected_inc_q <= corrected_seen;
      uncorrectable_inc_q <= uncorrectable_seen;
      tag_corrected_inc_q <= tag_corrected_seen;
      tag_uncorrectable_inc_q <= tag_uncorrectable_seen;
      stray_inc_q <= stray_seen;
    end
  end

  // Saturate the counts, a clear keeps the increment of its cycle
  // The clear selects after the saturating adder, because it follows penable late in the cycle. An
  // increment alone never saturates, so a cleared count takes it as it is.
  function automatic logic [COUNT_W-1:0] count_next(logic [COUNT_W-1:0] count, logic clear,
                                                    increment_t increment);
    logic [COUNT_W:0] sum;
    sum = (COUNT_W + 1)'(count) + (COUNT_W + 1)'(increment);
    if (clear) begin
      return COUNT_W'(increment);
    end
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  logic [COUNT_W-1:0] corrected_q;
  logic [COUNT_W-1:0] uncorrectable_q;
  logic [COUNT_W-1:0] tag_corrected_q;
  logic [COUNT_W-1:0] tag_uncorrectable_q;
  logic [COUNT_W-1:0] stray_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_q <= '0;
      uncorrectable_q <= '0;
      tag_corrected_q <= '0;
      tag_uncorrectable_q <= '0;
      stray_count_q <= '0;
    end else begin
      stray_count_q <= count_next(stray_count_q, clear_stray, stray_inc_q);
      corrected_q <= count_next(corrected_q, clear_corrected, corrected_inc_q);
      uncorrectable_q <= count_next(uncorrectable_q, clear_uncorrectable, uncorrectable_inc_q);
      tag_corrected_q <= count_next(tag_corrected_q, clear_tag_corrected, tag_corrected_inc_q);
      tag_uncorrectable_q <= count_next(tag_uncorrectable_q, clear_tag_uncorrectable,
                                        tag_uncorrectable_inc_q);
    end
  end

  // Log the first uncorrectable data word. Every other word counted in the same cycle overflows.
  logic uncorr_valid_q;
  logic uncorr_overflow_q;
  logic uncorr_valid_kept;
  logic [ERR_SET_W-1:0] first_set_q;
  logic [WAY_W-1:0] first_way_q;
  logic [WORD_IDX_W-1:0] first_word_q;
  logic [WORD_CHECK_W-1:0] first_syndrome_q;
  logic [SLICE_W-1:0] first_slice_q;

  assign uncorr_valid_kept = uncorr_valid_q && !status_clear[STATUS_UNCORR_VALID];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uncorr_valid_q <= 1'b0;
      uncorr_overflow_q <= 1'b0;
      first_set_q <= '0;
      first_way_q <= '0;
      first_word_q <= '0;
      first_syndrome_q <= '0;
      first_slice_q <= '0;
    end else begin
      uncorr_valid_q <= uncorr_valid_kept || uncorrectable_seen != '0;
      uncorr_overflow_q <= (uncorr_overflow_q && !status_clear[STATUS_UNCORR_OVERFLOW]) ||
          (uncorr_valid_kept && uncorrectable_seen != '0) ||
          uncorrectable_seen > increment_t'(1);
      if (!uncorr_valid_kept && uncorrectable_seen != '0) begin
        first_set_q <= data_set;
        first_way_q <= data_way;
        first_word_q <= data_word;
        first_syndrome_q <= data_syndrome;
        first_slice_q <= data_slice;
      end
    end
  end

  // Log the first uncorrectable tag
  logic tag_valid_q;
  logic tag_overflow_q;
  logic tag_valid_kept;
  logic [ERR_SET_W-1:0] tag_set_q;
  logic [WAY_W-1:0] tag_way_q;
  logic tag_dirty_q;
  logic [WORD_CHECK_W-1:0] tag_syndrome_q;
  logic [SLICE_W-1:0] tag_slice_q;

  assign tag_valid_kept = tag_valid_q && !tag_status_clear[STATUS_TAG_VALID];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
      tag_overflow_q <= 1'b0;
      tag_set_q <= '0;
      tag_way_q <= '0;
      tag_dirty_q <= 1'b0;
      tag_syndrome_q <= '0;
      tag_slice_q <= '0;
    end else begin
      tag_valid_q <= tag_valid_kept || tag_uncorrectable_seen != '0;
      tag_overflow_q <= (tag_overflow_q && !tag_status_clear[STATUS_TAG_OVERFLOW]) ||
          (tag_valid_kept && tag_uncorrectable_seen != '0) ||
          tag_uncorrectable_seen > increment_t'(1);
      if (!tag_valid_kept && tag_uncorrectable_seen != '0) begin
        tag_set_q <= tag_set;
        tag_way_q <= tag_way;
        tag_dirty_q <= tag_dirty;
        tag_syndrome_q <= tag_syndrome;
        tag_slice_q <= tag_slice;
      end
    end
  end

  // Log the first write-back error
  logic wb_valid_q;
  logic wb_overflow_q;
  logic wb_valid_kept;
  line_addr_t wb_line_q;
  logic wb_poison_q;
  logic wb_resp_q;

  assign wb_valid_kept = wb_valid_q && !status_clear[STATUS_WB_VALID];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
      wb_overflow_q <= 1'b0;
      wb_line_q <= '0;
      wb_poison_q <= 1'b0;
      wb_resp_q <= 1'b0;
    end else begin
      wb_valid_q <= wb_valid_kept || wb_seen != '0;
      wb_overflow_q <= (wb_overflow_q && !status_clear[STATUS_WB_OVERFLOW]) ||
          (wb_valid_kept && wb_seen != '0) || wb_seen > increment_t'(1);
      if (!wb_valid_kept && wb_seen != '0) begin
        wb_line_q   <= wb_line;
        wb_poison_q <= wb_poison;
        wb_resp_q   <= wb_resp;
      end
    end
  end

  // Log the first unexpected memory response
  logic stray_valid_q;
  logic stray_overflow_q;
  logic stray_valid_kept;
  logic [SLICE_W-1:0] stray_slice_q;
  logic stray_channel_q;
  logic [MEM_ID_W-1:0] stray_id_q;

  assign stray_valid_kept = stray_valid_q && !stray_status_clear[STATUS_STRAY_VALID];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stray_valid_q <= 1'b0;
      stray_overflow_q <= 1'b0;
      stray_slice_q <= '0;
      stray_channel_q <= 1'b0;
      stray_id_q <= '0;
    end else begin
      stray_valid_q <= stray_valid_kept || stray_seen != '0;
      stray_overflow_q <= (stray_overflow_q && !stray_status_clear[STATUS_STRAY_OVERFLOW]) ||
          (stray_valid_kept && stray_seen != '0) || stray_seen > increment_t'(1);
      if (!stray_valid_kept && stray_seen != '0) begin
        stray_slice_q <= stray_slice;
        stray_channel_q <= stray_channel;
        stray_id_q <= stray_id;
      end
    end
  end

  // Pack the register views
  logic [ADDR_W-1:0] wb_address;

  assign wb_address = {wb_line_q, OFFSET_W'(0)};
  assign corrected_count = corrected_q;
  assign uncorrectable_count = uncorrectable_q;
  assign first_syndrome = 32'(first_syndrome_q);
  assign wb_address_lo = wb_address[31:0];
  assign wb_address_hi = 32'(wb_address[ADDR_W-1:32]);
  assign tag_corrected_count = tag_corrected_q;
  assign tag_uncorrectable_count = tag_uncorrectable_q;
  assign tag_first_syndrome = 32'(tag_syndrome_q);
  assign stray_count = stray_count_q;

  // Place the location fields, with zeros between them
  always_comb begin
    first_location = '0;
    first_location[LOC_SET+:ERR_SET_W] = first_set_q;
    first_location[LOC_WAY+:WAY_W] = first_way_q;
    first_location[LOC_WORD+:WORD_IDX_W] = first_word_q;
    first_location[LOC_SLICE+:SLICE_W] = first_slice_q;
    tag_first_location = '0;
    tag_first_location[LOC_SET+:ERR_SET_W] = tag_set_q;
    tag_first_location[LOC_WAY+:WAY_W] = tag_way_q;
    tag_first_location[LOC_SLICE+:SLICE_W] = tag_slice_q;
    tag_first_location[LOC_DIRTY] = tag_dirty_q;
    stray_first = '0;
    stray_first[STRAY_ID+:MEM_ID_W] = stray_id_q;
    stray_first[STRAY_CHANNEL] = stray_channel_q;
    stray_first[STRAY_SLICE+:SLICE_W] = stray_slice_q;
  end

  always_comb begin
    status = '0;
    status[STATUS_UNCORR_VALID] = uncorr_valid_q;
    status[STATUS_UNCORR_OVERFLOW] = uncorr_overflow_q;
    status[STATUS_WB_VALID] = wb_valid_q;
    status[STATUS_WB_OVERFLOW] = wb_overflow_q;
    status[STATUS_WB_POISON] = wb_poison_q;
    status[STATUS_WB_RESP] = wb_resp_q;
    tag_status = '0;
    tag_status[STATUS_TAG_VALID] = tag_valid_q;
    tag_status[STATUS_TAG_OVERFLOW] = tag_overflow_q;
    stray_status = '0;
    stray_status[STATUS_STRAY_VALID] = stray_valid_q;
    stray_status[STATUS_STRAY_OVERFLOW] = stray_overflow_q;
  end

  assign uncorrectable_event = uncorrectable_seen != '0;
  assign tag_event = tag_uncorrectable_seen != '0;
  assign wb_event = wb_seen != '0;
  assign stray_event = stray_seen != '0;

endmodule
