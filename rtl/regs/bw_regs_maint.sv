// Maintenance registers

module bw_regs_maint
  import bw_pkg::*;
#(
    parameter int unsigned NUM_PARTS = 16
) (
    input logic clk,
    input logic rst_n,

    // Setup-phase decode of offsets 0x100 to 0x114
    input logic setup,
    input logic [2:0] read_index,
    input logic [31:0] wdata,
    input logic [31:0] byte_mask,
    input logic init_done,
    input logic way_busy,
    output logic [31:0] read_value,
    output logic refused,
    output logic [31:0] write_value,

    // Accepted write in the access phase
    input logic write,
    input logic [2:0] write_index,
    input logic [31:0] write_data,

    // Engine
    output logic start,
    output maint_op_e start_op,
    output maint_scope_e start_scope,
    output logic [PART_W-1:0] start_part,
    output line_addr_t start_first,
    output line_addr_t start_last,
    input logic busy,
    input logic done
);

  localparam logic [2:0] CMD = 3'(REG_MAINT_CMD[4:2]);
  localparam logic [2:0] ADDR_LO = 3'(REG_MAINT_ADDR_LO[4:2]);
  localparam logic [2:0] ADDR_HI = 3'(REG_MAINT_ADDR_HI[4:2]);
  localparam logic [2:0] END_LO = 3'(REG_MAINT_END_LO[4:2]);
  localparam logic [2:0] END_HI = 3'(REG_MAINT_END_HI[4:2]);
  localparam logic [2:0] STATUS = 3'(REG_MAINT_STATUS[4:2]);
  localparam logic [31:0] CMD_FIELDS = 32'h0000_0F33;
  localparam logic [31:0] LO_FIELDS = 32'hFFFF_FFC0;
  localparam logic [31:0] HI_FIELDS = 32'h0000_FFFF;
  localparam int unsigned LO_BITS = 32 - OFFSET_W;
  localparam logic [1:0] SCOPE_RESERVED = 2'd3;

  logic [31:0] cmd_q;
  line_addr_t first_q;
  line_addr_t last_q;
  logic done_q;

  // Decode reads and check writes
  logic [31:0] merged;
  maint_scope_e scope;

  assign merged = (read_value & ~byte_mask) | (wdata & byte_mask);
  assign scope = maint_scope_e'(merged[5:4]);

  always_comb begin
    read_value = '0;
    refused = 1'b0;
    write_value = '0;
    case (read_index)
      CMD: begin
        read_value = cmd_q;
        write_value = merged & CMD_FIELDS;
        refused = busy || way_busy || !init_done || merged[1:0] == MAINT_NONE ||
            merged[5:4] == SCOPE_RESERVED ||
            (scope == SCOPE_PART && 32'(merged[11:8]) >= NUM_PARTS) ||
            (scope == SCOPE_RANGE && last_q < first_q);
      end
      ADDR_LO: begin
        read_value = {first_q[LO_BITS-1:0], OFFSET_W'(0)};
        write_value = merged & LO_FIELDS;
      end
      ADDR_HI: begin
        read_value = 32'(first_q[LINE_ADDR_W-1:LO_BITS]);
        write_value = merged & HI_FIELDS;
      end
      END_LO: begin
        read_value = {last_q[LO_BITS-1:0], OFFSET_W'(0)};
        write_value = merged & LO_FIELDS;
      end
      END_HI: begin
        read_value = 32'(last_q[LINE_ADDR_W-1:LO_BITS]);
        write_value = merged & HI_FIELDS;
      end
      STATUS: begin
        read_value = {30'd0, done_q, busy};
        write_value = wdata & byte_mask;
      end
      default: ;
    endcase
  end

  // Apply accepted writes
  assign start = write && write_index == CMD;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q <= '0;
      first_q <= '0;
      last_q <= '0;
    end else if (write) begin
      case (write_index)
        CMD: cmd_q <= write_data;
        ADDR_LO: first_q[LO_BITS-1:0] <= write_data[31:OFFSET_W];
        ADDR_HI: first_q[LINE_ADDR_W-1:LO_BITS] <= write_data[15:0];
        END_LO: last_q[LO_BITS-1:0] <= write_data[31:OFFSET_W];
        END_HI: last_q[LINE_ADDR_W-1:LO_BITS] <= write_data[15:0];
        default: ;
      endcase
    end
  end

  // Capture the bounds that the refusal check reads, because a bound write can land before the start
  line_addr_t checked_first_q;
  line_addr_t checked_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_first_q <= '0;
      checked_last_q  <= '0;
    end else if (setup && read_index == CMD) begin
      checked_first_q <= first_q;
      checked_last_q  <= last_q;
    end
  end

  // Keep DONE when the done event meets its clear
  logic done_clear;

  assign done_clear = write && write_index == STATUS && write_data[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (start) begin
      done_q <= 1'b0;
    end else begin
      done_q <= (done_q && !done_clear) || done;
    end
  end

  assign start_op = maint_op_e'(write_data[1:0]);
  assign start_scope = maint_scope_e'(write_data[5:4]);
  assign start_part = write_data[11:8];
  assign start_first = checked_first_q;
  assign start_last = checked_last_q;

  logic unused_data;
  assign unused_data = ^{write_data[3:2], write_data[7:6]};

endmodule
