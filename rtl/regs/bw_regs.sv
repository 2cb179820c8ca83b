// APB register block

module bw_regs #(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned NUM_WAYS = 16,
    parameter int unsigned NUM_SETS = 2048,
    parameter int unsigned NUM_MSHRS = 48,
    parameter int unsigned NUM_PARTS = 16,
    parameter int unsigned HIST_ENTRIES = 16384
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output bw_pkg::cfg_t cfg,
    input bw_pkg::slice_status_t [NUM_SLICES-1:0] slice_status,
    input bw_pkg::slice_evt_t [NUM_SLICES-1:0] slice_evt,
    input bw_pkg::tag_err_t [NUM_SLICES-1:0] tag_err,
    input bw_pkg::data_err_t [NUM_SLICES-1:0] data_err,
    input bw_pkg::wb_err_t [NUM_SLICES-1:0] wb_err,
    input bw_pkg::mem_stray_t [NUM_SLICES-1:0] stray,
    output logic init_done,
    output logic irq,

    // Maintenance engine
    output logic maint_start,
    output bw_pkg::maint_op_e maint_op,
    output bw_pkg::maint_scope_e maint_scope,
    output logic [bw_pkg::PART_W-1:0] maint_part,
    output bw_pkg::line_addr_t maint_first,
    output bw_pkg::line_addr_t maint_last,
    input logic maint_busy,
    input logic maint_done,

    // Way power controller
    output logic way_start,
    output logic [bw_pkg::MAX_WAYS-1:0] way_enable,
    output logic [bw_pkg::WAKE_W-1:0] way_wake,
    input logic way_done,
    input bw_pkg::way_power_e [bw_pkg::MAX_WAYS-1:0] way_state,
    input logic [bw_pkg::MAX_WAYS-1:0] way_power_good,
    input logic [bw_pkg::MAX_WAYS-1:0] way_power_req,
    input logic [bw_pkg::MAX_WAYS-1:0] way_fault,
    input logic ways_ready
);

  import bw_pkg::*;

  localparam int unsigned IRQ_BITS = 7;
  localparam int unsigned IRQ_WB_ERR = 0;
  localparam int unsigned IRQ_ECC_UNCORR = 1;
  localparam int unsigned IRQ_MAINT_DONE = 2;
  localparam int unsigned IRQ_TAG_UNCORR = 3;
  localparam int unsigned IRQ_STRAY = 4;
  localparam int unsigned IRQ_WAY_DONE = 5;
  localparam int unsigned IRQ_WAY_FAULT = 6;
  localparam logic [NUM_WAYS-1:0] WAYS_ALL = '1;
  localparam logic [MAX_WAYS-1:0] WAYS_IMPLEMENTED = MAX_WAYS'(WAYS_ALL);
  localparam int unsigned MAP_FIELDS = 32 / PART_W;
  localparam logic [31:0] BUILD_VALUE = {
    1'b0,
    5'($clog2(HIST_ENTRIES)),
    5'(NUM_PARTS),
    7'(NUM_MSHRS),
    5'($clog2(NUM_SETS)),
    5'(NUM_WAYS),
    4'(NUM_SLICES)
  };

  if (NUM_SLICES < 1 || NUM_SLICES > MAX_SLICES || NUM_WAYS < 1 || NUM_WAYS > MAX_WAYS ||
      NUM_PARTS < 1 || NUM_PARTS > MAX_PARTS) begin : g_bad_params
    $error("bw_regs: parameters outside the supported range");
  end

  if (REG_PART_CNT_BASE[9] || !REG_STASH_CNT_BASE[9]) begin : g_bad_counter_map
    $error("bw_regs: address bit 9 must tell the stash counters from the partition counters");
  end

  typedef enum logic [4:0] {
    TARGET_NONE,
    TARGET_COST,
    TARGET_STASH_ENABLE,
    TARGET_IRQ_STATUS,
    TARGET_IRQ_ENABLE,
    TARGET_WAY_MASK,
    TARGET_PART_MAP,
    TARGET_ERR_CORR,
    TARGET_ERR_UNCORR,
    TARGET_ERR_STATUS,
    TARGET_MAINT,
    TARGET_TAG_CORR,
    TARGET_TAG_UNCORR,
    TARGET_TAG_STATUS,
    TARGET_STRAY_COUNT,
    TARGET_STRAY_STATUS,
    TARGET_WAYS
  } target_e;

  // Hold the stored registers
  logic stash_en_q;
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_enable_q;
  logic [MAX_PARTS-1:0][MAX_WAYS-1:0] way_mask_q;
  logic [NUM_REQUESTERS-1:0][PART_W-1:0] part_map_q;

  // Register slice status and way readiness at the block edge
  slice_status_t [NUM_SLICES-1:0] status_q;
  logic ways_ready_q;
  logic all_done;
  logic init_done_q;

  always_comb begin
    all_done = ways_ready_q;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      all_done &= status_q[s].init_done;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
      ways_ready_q <= 1'b0;
      init_done_q <= 1'b0;
    end else begin
      status_q <= slice_status;
      ways_ready_q <= ways_ready;
      init_done_q <= all_done;
    end
  end

  assign init_done = init_done_q;

  // Attach counters and error log
  logic counter_sample;
  logic counter_window;
  logic counter_stash;
  logic [PART_W-1:0] counter_part;
  logic [2:0] counter_word;
  logic [31:0] counter_data;
  logic counter_mapped;
  logic clear_corrected;
  logic clear_uncorrectable;
  logic [31:0] err_status_clear;
  logic [31:0] err_corrected;
  logic [31:0] err_uncorrectable;
  logic [31:0] err_location;
  logic [31:0] err_syndrome;
  logic [31:0] err_status;
  logic [31:0] err_wb_lo;
  logic [31:0] err_wb_hi;
  logic clear_tag_corrected;
  logic clear_tag_uncorrectable;
  logic [31:0] tag_status_clear;
  logic [31:0] tag_corrected;
  logic [31:0] tag_uncorrectable;
  logic [31:0] tag_location;
  logic [31:0] tag_syndrome;
  logic [31:0] tag_status;
  logic uncorrectable_event;
  logic tag_event;
  logic wb_event;
  logic clear_stray;
  logic [31:0] stray_status_clear;
  logic [31:0] stray_count;
  logic [31:0] stray_first;
  logic [31:0] stray_status;
  logic stray_event;

  bw_regs_counters #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_PARTS (NUM_PARTS)
  ) u_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .slice_evt  (slice_evt),
      .read_sample(counter_sample),
      .read_stash (counter_stash),
      .read_part  (counter_part),
      .read_word  (counter_word),
      .read_data  (counter_data),
      .read_mapped(counter_mapped)
  );

  bw_regs_errlog #(
      .NUM_SLICES(NUM_SLICES)
  ) u_errlog (
      .clk                (clk),
      .rst_n              (rst_n),
      .data_err               (data_err),
      .tag_err                (tag_err),
      .wb_err                 (wb_err),
      .stray                  (stray),
      .clear_corrected        (clear_corrected),
      .clear_uncorrectable    (clear_uncorrectable),
      .clear_tag_corrected    (clear_tag_corrected),
      .clear_tag_uncorrectable(clear_tag_uncorrectable),
      .status_clear           (err_status_clear),
      .tag_status_clear       (tag_status_clear),
      .clear_stray            (clear_stray),
      .stray_status_clear     (stray_status_clear),
      .corrected_count        (err_corrected),
      .uncorrectable_count    (err_uncorrectable),
      .first_location         (err_location),
      .first_syndrome         (err_syndrome),
      .status                 (err_status),
      .wb_address_lo          (err_wb_lo),
      .wb_address_hi          (err_wb_hi),
      .tag_corrected_count    (tag_corrected),
      .tag_uncorrectable_count(tag_uncorrectable),
      .tag_first_location     (tag_location),
      .tag_first_syndrome     (tag_syndrome),
      .tag_status             (tag_status),
      .stray_count            (stray_count),
      .stray_first            (stray_first),
      .stray_status           (stray_status),
      .uncorrectable_event    (uncorrectable_event),
      .tag_event              (tag_event),
      .wb_event               (wb_event),
      .stray_event            (stray_event)
  );

  // Cost learning, maintenance and way power register decode
  logic [31:0] cost_read;
  logic cost_refused;
  logic [31:0] cost_write;
  cfg_t cost_cfg;
  logic [31:0] maint_read;
  logic maint_refused;
  logic [31:0] maint_write;
  logic [31:0] ways_read;
  logic ways_refused;
  logic [31:0] ways_write;
  logic ways_busy;
  logic [MAX_WAYS-1:0] ways_on;
  logic [MAX_WAYS-1:0] ways_new;

  // Hold the access phase in reset and for one cycle after it
  logic ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Decode the setup phase
  // Decode again in the first access cycle after a reset, because the reset cleared the decision
  // of the setup phase.
  logic setup;
  logic access;
  logic [31:0] byte_mask;
  logic [3:0] index;

  assign setup = psel && (!penable || !ready_q);
  assign access = psel && penable;
  assign byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign index = paddr[5:2];

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [31:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  function automatic logic part_map_ok(logic [31:0] value);
    for (int unsigned f = 0; f < MAP_FIELDS; f++) begin
      if (32'(value[f*PART_W+:PART_W]) >= NUM_PARTS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic [31:0] read_value;
  logic mapped;
  logic writable;
  logic refused;
  target_e target;
  logic [31:0] write_value;
  logic [31:0] merged;
  logic [31:0] map_value;

  assign map_value = part_map_q[index[2:0]*MAP_FIELDS+:MAP_FIELDS];
  assign counter_window = paddr[15:9] == REG_PART_CNT_BASE[15:9] ||
      paddr[15:7] == REG_STASH_CNT_BASE[15:7];

  // Select the counter array with address bit 9 alone, which tells the two windows apart, so that
  // the wide counter mux does not wait for the full compare. Outside the windows the counters'
  // read is not used and no sample is taken.
  assign counter_stash = paddr[9];
  assign counter_part = counter_stash ? paddr[6:3] : paddr[8:5];
  assign counter_word = counter_stash ? {2'b00, paddr[2]} : paddr[4:2];
  assign counter_sample = setup && !pwrite &&
      counter_window;

  always_comb begin
    read_value = '0;
    mapped = 1'b1;
    writable = 1'b0;
    refused = 1'b0;
    target = TARGET_NONE;
    merged = '0;
    write_value = '0;

    if (paddr[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else if (counter_window) begin
      read_value = counter_data;
      mapped = counter_mapped;
    end else if (paddr[15:6] == REG_WAY_MASK_BASE[15:6]) begin
      writable = 1'b1;
      target   = TARGET_WAY_MASK;
      if (32'(index) < NUM_PARTS) begin
        read_value = 32'(way_mask_q[index]);
        merged = merge(read_value, pwdata, byte_mask) & 32'(WAYS_IMPLEMENTED);
        refused = (merged & 32'(ways_on & ways_new)) == '0;
      end else begin
        refused = 1'b1;
      end
      write_value = merged;
    end else if (paddr[15:5] == REG_PART_MAP_BASE[15:5]) begin
      writable = 1'b1;
      target = TARGET_PART_MAP;
      read_value = map_value;
      merged = merge(read_value, pwdata, byte_mask);
      refused = !part_map_ok(merged);
      write_value = merged;
    end else if (paddr[15:5] == REG_SLICE_STATUS_BASE[15:5]) begin
      if (32'(index[2:0]) < NUM_SLICES) begin
        read_value = 32'(status_q[index[2:0]]);
      end
    end else begin
      case (paddr)
        REG_ID: read_value = ID_VALUE;
        REG_BUILD: read_value = BUILD_VALUE;
        REG_INIT_STATUS: begin
          read_value[0] = all_done;
          read_value[1] = ways_ready_q;
          for (int unsigned s = 0; s < NUM_SLICES; s++) begin
            read_value[8+s] = status_q[s].init_done;
          end
        end
        REG_QDEPTH_WEIGHT, REG_POLICY_MODE, REG_THRESH_INIT, REG_THRESH_LIMITS, REG_BAND,
        REG_PERIOD, REG_TOLERANCE, REG_IO_COST, REG_THRESH_SCOPE, REG_THRESH_SELECT: begin
          writable = 1'b1;
          target = TARGET_COST;
          read_value = cost_read;
          refused = cost_refused;
          write_value = cost_write;
        end
        REG_STASH_ENABLE: begin
          writable = 1'b1;
          target = TARGET_STASH_ENABLE;
          read_value = 32'(stash_en_q);
          write_value = merge(read_value, pwdata, byte_mask);
        end
        REG_IRQ_STATUS: begin
          writable = 1'b1;
          target = TARGET_IRQ_STATUS;
          read_value = 32'(irq_status_q);
          write_value = pwdata & byte_mask;
        end
        REG_IRQ_ENABLE: begin
          writable = 1'b1;
          target = TARGET_IRQ_ENABLE;
          read_value = 32'(irq_enable_q);
          write_value = merge(read_value, pwdata, byte_mask);
        end
        REG_ERR_CORR_COUNT: begin
          writable = 1'b1;
          target = TARGET_ERR_CORR;
          read_value = err_corrected;
        end
        REG_ERR_UNCORR_COUNT: begin
          writable = 1'b1;
          target = TARGET_ERR_UNCORR;
          read_value = err_uncorrectable;
        end
        REG_ERR_FIRST_LOC: read_value = err_location;
        REG_ERR_FIRST_SYND: read_value = err_syndrome;
        REG_ERR_STATUS: begin
          writable = 1'b1;
          target = TARGET_ERR_STATUS;
          read_value = err_status;
          write_value = pwdata & byte_mask;
        end
        REG_MAINT_CMD, REG_MAINT_ADDR_LO, REG_MAINT_ADDR_HI, REG_MAINT_END_LO, REG_MAINT_END_HI,
        REG_MAINT_STATUS: begin
          writable = 1'b1;
          target = TARGET_MAINT;
          read_value = maint_read;
          refused = maint_refused;
          write_value = maint_write;
        end
        REG_WAY_ENABLE, REG_WAY_STATUS, REG_WAY_WAKE, REG_WAY_FAULT: begin
          writable = 1'b1;
          target = TARGET_WAYS;
          read_value = ways_read;
          refused = ways_refused;
          write_value = ways_write;
        end
        REG_WAY_STATE, REG_WAY_POWER: read_value = ways_read;
        REG_WB_ERR_ADDR_LO: read_value = err_wb_lo;
        REG_WB_ERR_ADDR_HI: read_value = err_wb_hi;
        REG_TAG_CORR_COUNT: begin
          writable = 1'b1;
          target = TARGET_TAG_CORR;
          read_value = tag_corrected;
        end
        REG_TAG_UNCORR_COUNT: begin
          writable = 1'b1;
          target = TARGET_TAG_UNCORR;
          read_value = tag_uncorrectable;
        end
        REG_TAG_FIRST_LOC: read_value = tag_location;
        REG_TAG_FIRST_SYND: read_value = tag_syndrome;
        REG_TAG_ERR_STATUS: begin
          writable = 1'b1;
          target = TARGET_TAG_STATUS;
          read_value = tag_status;
          write_value = pwdata & byte_mask;
        end
        REG_STRAY_COUNT: begin
          writable = 1'b1;
          target = TARGET_STRAY_COUNT;
          read_value = stray_count;
        end
        REG_STRAY_FIRST: read_value = stray_first;
        REG_STRAY_STATUS: begin
          writable = 1'b1;
          target = TARGET_STRAY_STATUS;
          read_value = stray_status;
          write_value = pwdata & byte_mask;
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  // Register the decision for the access phase
  logic error_q;
  logic write_q;
  target_e target_q;
  logic [3:0] index_q;
  logic [31:0] write_value_q;
  logic [31:0] prdata_q;
  logic write_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q <= 1'b0;
      write_q <= 1'b0;
      target_q <= TARGET_NONE;
      index_q <= '0;
      write_value_q <= '0;
      prdata_q <= '0;
    end else if (setup) begin
      error_q <= !mapped || (pwrite && (!writable || refused));
      write_q <= pwrite && mapped && writable && !refused;
      target_q <= target;
      index_q <= index;
      write_value_q <= write_value;
      prdata_q <= pwrite || !mapped ? '0 : read_value;
    end else if (access) begin
      error_q <= 1'b0;
      write_q <= 1'b0;
    end
  end

  assign write_done = access && write_q;
  assign prdata = prdata_q;
  assign pready = ready_q && rst_n;
  assign pslverr = error_q;

  // Attach cost learning registers
  bw_regs_cost #(
      .NUM_PARTS(NUM_PARTS)
  ) u_cost (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_index (index),
      .wdata      (pwdata),
      .byte_mask  (byte_mask),
      .read_value (cost_read),
      .refused    (cost_refused),
      .write_value(cost_write),
      .write      (write_done && target_q == TARGET_COST),
      .write_index(index_q),
      .write_data (write_value_q),
      .cfg        (cost_cfg)
  );

  // Attach maintenance registers
  bw_regs_maint #(
      .NUM_PARTS(NUM_PARTS)
  ) u_maint (
      .clk        (clk),
      .rst_n      (rst_n),
      .setup      (setup),
      .read_index (paddr[4:2]),
      .wdata      (pwdata),
      .byte_mask  (byte_mask),
      .init_done  (all_done),
      .way_busy   (ways_busy),
      .read_value (maint_read),
      .refused    (maint_refused),
      .write_value(maint_write),
      .write      (write_done && target_q == TARGET_MAINT),
      .write_index(index_q[2:0]),
      .write_data (write_value_q),
      .start      (maint_start),
      .start_op   (maint_op),
      .start_scope(maint_scope),
      .start_part (maint_part),
      .start_first(maint_first),
      .start_last (maint_last),
      .busy       (maint_busy),
      .done       (maint_done)
  );

  // Attach way power registers
  logic way_complete;
  logic way_fault_event;

  bw_regs_ways #(
      .NUM_WAYS (NUM_WAYS),
      .NUM_PARTS(NUM_PARTS)
  ) u_ways (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_index (paddr[4:2]),
      .wdata      (pwdata),
      .byte_mask  (byte_mask),
      .init_done  (all_done),
      .maint_busy (maint_busy),
      .way_mask   (way_mask_q),
      .read_value (ways_read),
      .refused    (ways_refused),
      .write_value(ways_write),
      .busy       (ways_busy),
      .on_ways    (ways_on),
      .new_ways   (ways_new),
      .write      (write_done && target_q == TARGET_WAYS),
      .write_index(index_q[2:0]),
      .write_data (write_value_q),
      .start      (way_start),
      .enable     (way_enable),
      .wake       (way_wake),
      .done       (way_done),
      .state      (way_state),
      .power_good (way_power_good),
      .power_req  (way_power_req),
      .fault      (way_fault),
      .complete   (way_complete),
      .fault_event(way_fault_event)
  );

  // Apply accepted writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_en_q <= 1'b1;
      irq_enable_q <= '0;
    end else begin
      if (write_done) begin
        case (target_q)
          TARGET_STASH_ENABLE: stash_en_q <= write_value_q[0];
          TARGET_IRQ_ENABLE: irq_enable_q <= write_value_q[IRQ_BITS-1:0];
          default: ;
        endcase
      end
    end
  end

  // Write way masks and requester map
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < MAX_PARTS; p++) begin
        way_mask_q[p] <= p < NUM_PARTS ? WAYS_IMPLEMENTED : '0;
      end
      part_map_q <= '0;
    end else if (write_done && target_q == TARGET_WAY_MASK) begin
      way_mask_q[index_q] <= write_value_q[MAX_WAYS-1:0];
    end else if (write_done && target_q == TARGET_PART_MAP) begin
      part_map_q[index_q[2:0]*MAP_FIELDS+:MAP_FIELDS] <= write_value_q;
    end
  end

  // Clear the error log
  assign clear_corrected = write_done && target_q == TARGET_ERR_CORR;
  assign clear_uncorrectable = write_done && target_q == TARGET_ERR_UNCORR;
  assign err_status_clear = write_done && target_q == TARGET_ERR_STATUS ? write_value_q : '0;
  assign clear_tag_corrected = write_done && target_q == TARGET_TAG_CORR;
  assign clear_tag_uncorrectable = write_done && target_q == TARGET_TAG_UNCORR;
  assign tag_status_clear = write_done && target_q == TARGET_TAG_STATUS ? write_value_q : '0;
  assign clear_stray = write_done && target_q == TARGET_STRAY_COUNT;
  assign stray_status_clear = write_done && target_q == TARGET_STRAY_STATUS ? write_value_q : '0;

  // Set interrupt status, a set wins over a clear in the same cycle
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_WB_ERR] = wb_event;
    irq_set[IRQ_ECC_UNCORR] = uncorrectable_event;
    irq_set[IRQ_MAINT_DONE] = maint_done;
    irq_set[IRQ_TAG_UNCORR] = tag_event;
    irq_set[IRQ_STRAY] = stray_event;
    irq_set[IRQ_WAY_DONE] = way_complete;
    irq_set[IRQ_WAY_FAULT] = way_fault_event;
    irq_clear = write_done && target_q == TARGET_IRQ_STATUS ? write_value_q[IRQ_BITS-1:0] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // Drive the configuration from the stored registers. Each reader registers it at its own edge,
  // so a write reaches every reader in the second cycle after the access phase.
  always_comb begin
    cfg = cost_cfg;
    cfg.stash_en = stash_en_q;
    cfg.way_mask = way_mask_q;
    cfg.part_map = part_map_q;
  end

  // Ignore PPROT
  logic unused_inputs;
  assign unused_inputs = ^pprot;

endmodule
