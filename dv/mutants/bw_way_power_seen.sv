// Way power controller as the register block reads it

module bw_way_power_seen
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned NUM_WAYS   = 16
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [MAX_WAYS-1:0] enable,
    input logic [WAKE_W-1:0] wake,
    output logic done,
    output way_power_e [MAX_WAYS-1:0] state,
    output logic [MAX_WAYS-1:0] power_good,
    output logic [MAX_WAYS-1:0] power_req,
    output logic [MAX_WAYS-1:0] fault,
    output logic ready,
    output logic [NUM_WAYS-1:0] way_power_req,
    input logic [NUM_WAYS-1:0] way_power_ack,
    output logic drain_start,
    output logic [MAX_WAYS-1:0] drain_ways,
    input logic drain_done,
    output way_power_t [NUM_SLICES-1:0] slice_power
);

  localparam logic [NUM_WAYS-1:0] WAYS_ALL = '1;
  localparam logic [MAX_WAYS-1:0] WAYS_IMPLEMENTED = MAX_WAYS'(WAYS_ALL);

  logic [MAX_WAYS-1:0] fault_raw;

  bw_way_power #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_WAYS  (NUM_WAYS)
  ) u_power (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .enable       (enable),
      .wake         (wake),
      .done         (done),
      .state        (state),
      .power_good   (power_good),
      .power_req    (power_req),
      .fault        (fault_raw),
      .ready        (ready),
      .way_power_req(way_power_req),
      .way_power_ack(way_power_ack),
      .drain_start  (drain_start),
      .drain_ways   (drain_ways),
      .drain_done   (drain_done),
      .slice_power  (slice_power)
  );

  // Mask the fault bits of ways the build lacks, as the WAY_FAULT register does
  assign fault = fault_raw & WAYS_IMPLEMENTED;

endmodule
