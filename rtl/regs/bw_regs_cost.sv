// Cost learning registers

module bw_regs_cost
  import bw_pkg::*;
#(
    parameter int unsigned NUM_PARTS = 16
) (
    input logic clk,
    input logic rst_n,

    // Setup-phase decode of offsets 0x00C to 0x03C
    input logic [3:0] read_index,
    input logic [31:0] wdata,
    input logic [31:0] byte_mask,
    output logic [31:0] read_value,
    output logic refused,
    output logic [31:0] write_value,

    // Accepted write in the access phase
    input logic write,
    input logic [3:0] write_index,
    input logic [31:0] write_data,

    // Cost learning fields of the configuration, the rest zero
    output cfg_t cfg
);

  localparam logic [3:0] WEIGHT = REG_QDEPTH_WEIGHT[5:2];
  localparam logic [3:0] MODE = REG_POLICY_MODE[5:2];
  localparam logic [3:0] INIT = REG_THRESH_INIT[5:2];
  localparam logic [3:0] LIMITS = REG_THRESH_LIMITS[5:2];
  localparam logic [3:0] BAND = REG_BAND[5:2];
  localparam logic [3:0] PERIOD = REG_PERIOD[5:2];
  localparam logic [3:0] TOLERANCE = REG_TOLERANCE[5:2];
  localparam logic [3:0] IO_COST = REG_IO_COST[5:2];
  localparam logic [3:0] SCOPE = REG_THRESH_SCOPE[5:2];
  localparam logic [3:0] SELECT = REG_THRESH_SELECT[5:2];
  localparam logic [1:0] MODE_RESERVED = 2'd3;

  // Hold the stored registers
  weight_t weight_q;
  policy_mode_e mode_q;
  count_t thresh_init_q;
  count_t thresh_lo_q;
  count_t thresh_hi_q;
  count_t band_lo_q;
  count_t band_hi_q;
  logic [PERIOD_LOG2_W-1:0] period_log2_q;
  count_t tolerance_q;
  logic io_high_q;
  logic scope_q;
  logic [PART_W-1:0] select_q;
  logic thresh_load_q;
  logic restart_q;

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [31:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // Decode reads and check writes
  logic [31:0] merged;

  always_comb begin
    read_value = '0;
    refused = 1'b0;
    merged = '0;
    write_value = '0;
    case (read_index)
      WEIGHT: begin
        read_value = 32'(weight_q);
        write_value = merge(read_value, wdata, byte_mask);
      end
      MODE: begin
        read_value = 32'(mode_q);
        merged = merge(read_value, wdata, byte_mask);
        refused = merged[1:0] == MODE_RESERVED;
        write_value = 32'(merged[1:0]);
      end
      INIT: begin
        read_value = 32'(thresh_init_q);
        write_value = merge(read_value, wdata, byte_mask);
      end
      LIMITS: begin
        read_value = {thresh_hi_q, thresh_lo_q};
        merged = merge(read_value, wdata, byte_mask);
        refused = merged[15:0] > merged[31:16];
        write_value = merged;
      end
      BAND: begin
        read_value = {band_hi_q, band_lo_q};
        merged = merge(read_value, wdata, byte_mask);
        refused = merged[15:0] > merged[31:16];
        write_value = merged;
      end
      PERIOD: begin
        read_value = 32'(period_log2_q);
        merged = merge(read_value, wdata, byte_mask);
        refused = merged[PERIOD_LOG2_W-1:0] < PERIOD_LOG2_W'(PERIOD_LOG2_MIN) ||
            merged[PERIOD_LOG2_W-1:0] > PERIOD_LOG2_W'(PERIOD_LOG2_MAX);
        write_value = merged;
      end
      TOLERANCE: begin
        read_value = 32'(tolerance_q);
        write_value = merge(read_value, wdata, byte_mask);
      end
      IO_COST: begin
        read_value = 32'(io_high_q);
        write_value = merge(read_value, wdata, byte_mask);
      end
      SCOPE: begin
        read_value = 32'(scope_q);
        write_value = merge(read_value, wdata, byte_mask);
      end
      SELECT: begin
        read_value = 32'(select_q);
        merged = merge(read_value, wdata, byte_mask);
        refused = 32'(merged[PART_W-1:0]) >= NUM_PARTS;
        write_value = merged;
      end
      default: ;
    endcase
  end

  // Apply accepted writes
  // A THRESH_INIT or THRESH_SCOPE write also pulses its load or restart in the next cycle, which
  // the slices register, so that both act in the second cycle after the access phase.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_q <= '0;
      mode_q <= MODE_AUTO;
      thresh_init_q <= THRESH_RESET;
      thresh_lo_q <= THRESH_LO_RESET;
      thresh_hi_q <= THRESH_HI_RESET;
      band_lo_q <= BAND_LO_RESET;
      band_hi_q <= BAND_HI_RESET;
      period_log2_q <= PERIOD_LOG2_RESET;
      tolerance_q <= TOLERANCE_RESET;
      io_high_q <= 1'b0;
      scope_q <= 1'b0;
      select_q <= '0;
      thresh_load_q <= 1'b0;
      restart_q <= 1'b0;
    end else begin
      thresh_load_q <= write && write_index == INIT;
      restart_q <= write && write_index == SCOPE;
      if (write) begin
        case (write_index)
          WEIGHT: weight_q <= write_data[WEIGHT_W-1:0];
          MODE: mode_q <= policy_mode_e'(write_data[1:0]);
          INIT: thresh_init_q <= write_data[15:0];
          LIMITS: {thresh_hi_q, thresh_lo_q} <= write_data;
          BAND: {band_hi_q, band_lo_q} <= write_data;
          PERIOD: period_log2_q <= write_data[PERIOD_LOG2_W-1:0];
          TOLERANCE: tolerance_q <= write_data[15:0];
          IO_COST: io_high_q <= write_data[0];
          SCOPE: scope_q <= write_data[0];
          SELECT: select_q <= write_data[PART_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // Drive the cost learning fields
  always_comb begin
    cfg = '0;
    cfg.qdepth_weight = weight_q;
    cfg.mode = mode_q;
    cfg.thresh_load = thresh_load_q;
    cfg.thresh_init = thresh_init_q;
    cfg.thresh_lo = thresh_lo_q;
    cfg.thresh_hi = thresh_hi_q;
    cfg.band_lo = band_lo_q;
    cfg.band_hi = band_hi_q;
    cfg.period_log2 = period_log2_q;
    cfg.tolerance = tolerance_q;
    cfg.io_high = io_high_q;
    cfg.thresh_scope = scope_q;
    cfg.thresh_restart = restart_q;
    cfg.thresh_select = select_q;
  end

endmodule
