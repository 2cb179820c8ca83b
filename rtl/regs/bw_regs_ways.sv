// Way power registers

module bw_regs_ways
  import bw_pkg::*;
#(
    parameter int unsigned NUM_WAYS  = 16,
    parameter int unsigned NUM_PARTS = 16
) (
    input logic clk,
    input logic rst_n,

    // Setup-phase decode of offsets 0x180 to 0x194
    input logic [2:0] read_index,
    input logic [31:0] wdata,
    input logic [31:0] byte_mask,
    input logic init_done,
    input logic maint_busy,
    input logic [MAX_PARTS-1:0][MAX_WAYS-1:0] way_mask,
    output logic [31:0] read_value,
    output logic refused,
    output logic [31:0] write_value,

    // Register state that other checks read
    output logic busy,
    output logic [MAX_WAYS-1:0] on_ways,
    output logic [MAX_WAYS-1:0] new_ways,

    // Accepted write in the access phase
    input logic write,
    input logic [2:0] write_index,
    input logic [31:0] write_data,

    // Way power controller
    output logic start,
    output logic [MAX_WAYS-1:0] enable,
    output logic [WAKE_W-1:0] wake,
    input logic done,
    input way_power_e [MAX_WAYS-1:0] state,
    input logic [MAX_WAYS-1:0] power_good,
    input logic [MAX_WAYS-1:0] power_req,
    input logic [MAX_WAYS-1:0] fault,
    output logic complete,
    output logic fault_event
);

  localparam logic [2:0] ENABLE = 3'(REG_WAY_ENABLE[4:2]);
  localparam logic [2:0] STATUS = 3'(REG_WAY_STATUS[4:2]);
  localparam logic [2:0] STATE = 3'(REG_WAY_STATE[4:2]);
  localparam logic [2:0] POWER = 3'(REG_WAY_POWER[4:2]);
  localparam logic [2:0] WAKE = 3'(REG_WAY_WAKE[4:2]);
  localparam logic [2:0] FAULT = 3'(REG_WAY_FAULT[4:2]);
  localparam logic [NUM_WAYS-1:0] WAYS_ALL = '1;
  localparam logic [MAX_WAYS-1:0] WAYS_IMPLEMENTED = MAX_WAYS'(WAYS_ALL);

  logic [MAX_WAYS-1:0] enable_q;
  logic [MAX_WAYS-1:0] on_q;
  logic [WAKE_W-1:0] wake_q;
  logic busy_q;
  logic done_q;
  logic [MAX_WAYS-1:0] fault_q;

  // Check a new way set against every partition
  logic [31:0] enable_merged;
  logic [31:0] wake_merged;
  logic [MAX_WAYS-1:0] wanted;
  logic partition_stranded;

  assign enable_merged = (32'(enable_q) & ~byte_mask) | (wdata & byte_mask);
  assign wake_merged = (32'(wake_q) & ~byte_mask) | (wdata & byte_mask);
  assign wanted = enable_merged[MAX_WAYS-1:0] & WAYS_IMPLEMENTED;

  always_comb begin
    partition_stranded = 1'b0;
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      partition_stranded |= (way_mask[p] & on_q & wanted) == '0;
    end
  end

  // Decode reads and check writes
  always_comb begin
    read_value = '0;
    refused = 1'b0;
    write_value = '0;
    case (read_index)
      ENABLE: begin
        read_value = 32'(enable_q);
        write_value = 32'(wanted);
        refused = busy_q || maint_busy || !init_done || wanted == '0 || partition_stranded;
      end
      STATUS: begin
        read_value  = {30'd0, done_q, busy_q};
        write_value = wdata & byte_mask;
      end
      STATE: begin
        for (int unsigned w = 0; w < NUM_WAYS; w++) begin
          read_value[2*w+:2] = state[w];
        end
      end
      POWER: read_value = {power_good & WAYS_IMPLEMENTED, power_req & WAYS_IMPLEMENTED};
      WAKE: begin
        read_value  = 32'(wake_q);
        write_value = 32'(wake_merged[WAKE_W-1:0]);
      end
      FAULT: begin
        read_value  = 32'(fault_q);
        write_value = wdata & byte_mask;
      end
      default: ;
    endcase
  end

  // Start a transition on an accepted WAY_ENABLE write
  assign start = write && write_index == ENABLE;
  assign enable = write_data[MAX_WAYS-1:0];

  // Count only a completion that ends a started transition, so the wake after reset sets no flag
  assign complete = done && busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= WAYS_IMPLEMENTED;
      on_q <= WAYS_IMPLEMENTED;
      wake_q <= WAY_WAKE_RESET;
      busy_q <= 1'b0;
    end else begin
      if (start) begin
        enable_q <= enable;
        busy_q   <= 1'b1;
      end else if (complete) begin
        on_q   <= enable_q;
        busy_q <= 1'b0;
      end
      if (write && write_index == WAKE) begin
        wake_q <= write_data[WAKE_W-1:0];
      end
    end
  end

  // Keep DONE when the completion meets its clear
  logic done_clear;

  assign done_clear = write && write_index == STATUS && write_data[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (start) begin
      done_q <= 1'b0;
    end else begin
      done_q <= (done_q && !done_clear) || complete;
    end
  end

  // Keep each fault bit until a write of 1 clears it, and let a fault win over its clear
  logic [MAX_WAYS-1:0] fault_set;
  logic [MAX_WAYS-1:0] fault_clear;

  assign fault_set = fault & WAYS_IMPLEMENTED;
  assign fault_clear = write && write_index == FAULT ? write_data[MAX_WAYS-1:0] : '0;
  assign fault_event = fault_set != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_q <= '0;
    end else begin
      fault_q <= (fault_q & ~fault_clear) | fault_set;
    end
  end

  assign busy = busy_q;
  assign on_ways = on_q;
  assign new_ways = enable_q;
  assign wake = wake_q;

  logic unused_data;
  assign unused_data = ^{write_data[31:MAX_WAYS], enable_merged[31:MAX_WAYS], wake_merged[31:WAKE_W]};

endmodule
