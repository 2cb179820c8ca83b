// Way power controller

module bw_way_power
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8,
    parameter int unsigned NUM_WAYS   = 16
) (
    input logic clk,
    input logic rst_n,

    // Register block
    input logic start,
    input logic [MAX_WAYS-1:0] enable,
    input logic [WAKE_W-1:0] wake,
    output logic done,
    output way_power_e [MAX_WAYS-1:0] state,
    output logic [MAX_WAYS-1:0] power_good,
    output logic [MAX_WAYS-1:0] power_req,
    output logic [MAX_WAYS-1:0] fault,
    output logic ready,

    // Power pins
    output logic [NUM_WAYS-1:0] way_power_req,
    input  logic [NUM_WAYS-1:0] way_power_ack,

    // Maintenance engine
    output logic drain_start,
    output logic [MAX_WAYS-1:0] drain_ways,
    input logic drain_done,

    // Slices
    output way_power_t [NUM_SLICES-1:0] slice_power
);

  localparam logic [MAX_WAYS-1:0] BUILT_WAYS = {MAX_WAYS{1'b1}} >> (MAX_WAYS - NUM_WAYS);

  if (NUM_SLICES < 1 || NUM_SLICES > MAX_SLICES || NUM_WAYS < 1 || NUM_WAYS > MAX_WAYS) begin : g_bad_params
    $error("bw_way_power: parameters outside the supported range");
  end

  // Synchronize power-good
  logic [NUM_WAYS-1:0] good;

  bw_sync #(
      .WIDTH(NUM_WAYS)
  ) u_sync (
      .clk(clk),
      .d  (way_power_ack),
      .q  (good)
  );

  // Keep the previous synchronized power-good to see its edges
  // No reset is needed, because every way is waking with its RAMs shut down during and after reset,
  // where no edge is a fault.
  logic [NUM_WAYS-1:0] good_q;

  always_ff @(posedge clk) begin
    good_q <= good;
  end

  // Split the write into leaving and joining ways
  logic [MAX_WAYS-1:0] on_ways;
  logic [NUM_WAYS-1:0] off_ways;
  logic [MAX_WAYS-1:0] leaving;
  logic [NUM_WAYS-1:0] joining;

  assign leaving = on_ways & ~enable;
  assign joining = off_ways & enable[NUM_WAYS-1:0];

  // Step each way
  way_power_e [MAX_WAYS-1:0] state_next;
  logic [MAX_WAYS-1:0] shutdown_next;
  logic [MAX_WAYS-1:0] req_q;
  logic [MAX_WAYS-1:0] moving;

  for (genvar w = 0; w < MAX_WAYS; w++) begin : g_way
    if (w < NUM_WAYS) begin : g_built
      way_power_e state_q;
      way_power_e next;
      logic shut_q;
      logic shut_next;
      logic [WAKE_W-1:0] settle_q;
      logic [WAKE_W-1:0] settle_next;
      logic request_q;
      logic fault_q;
      logic fault_now;

      always_comb begin
        next = state_q;
        shut_next = shut_q;
        settle_next = settle_q;

        case (state_q)
          WAY_ON: begin
            if (start && leaving[w]) begin
              next = WAY_DRAINING;
            end
          end
          WAY_DRAINING: begin
            if (!shut_q) begin
              shut_next = drain_done;
            end else if (!good[w]) begin
              next = WAY_OFF;
            end
          end
          WAY_OFF: begin
            if (start && joining[w]) begin
              next = WAY_WAKING;
            end
          end
          // Waking
          default: begin
            if (shut_q) begin
              if (good[w]) begin
                shut_next   = 1'b0;
                settle_next = wake;
                if (wake == '0) begin
                  next = WAY_ON;
                end
              end
            end else if (settle_q <= WAKE_W'(1)) begin
              next = WAY_ON;
            end else begin
              settle_next = settle_q - 1'b1;
            end
          end
        endcase
      end

      // Wake every way at reset, with its RAMs shut down until power-good is seen again
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          state_q <= WAY_WAKING;
          shut_q <= 1'b1;
          settle_q <= '0;
          request_q <= 1'b1;
        end else begin
          state_q <= next;
          shut_q <= shut_next;
          settle_q <= settle_next;
          request_q <= state_q == WAY_ON || state_q == WAY_WAKING || (state_q == WAY_DRAINING && !shut_q);
        end
      end

      // Flag a fall of power-good while the RAMs run, or a rise while the way is off
      assign fault_now = (good_q[w] && !good[w] && !shut_q) || (!good_q[w] && good[w] && state_q == WAY_OFF);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          fault_q <= 1'b0;
        end else begin
          fault_q <= fault_now;
        end
      end

      assign state[w] = state_q;
      assign state_next[w] = next;
      assign shutdown_next[w] = shut_next;
      assign req_q[w] = request_q;
      assign fault[w] = fault_q;
      assign on_ways[w] = state_q == WAY_ON;
      assign off_ways[w] = state_q == WAY_OFF;
      assign moving[w] = state_q == WAY_DRAINING || state_q == WAY_WAKING;
      assign power_good[w] = good[w];
    end else begin : g_absent
      assign state[w] = WAY_OFF;
      assign state_next[w] = WAY_OFF;
      assign shutdown_next[w] = 1'b0;
      assign req_q[w] = 1'b0;
      assign fault[w] = 1'b0;
      assign on_ways[w] = 1'b0;
      assign moving[w] = 1'b0;
      assign power_good[w] = 1'b0;
    end
  end

  assign power_req = req_q;
  assign way_power_req = req_q[NUM_WAYS-1:0];

  // Derive the slice vectors from the next states
  way_power_t power_next;

  always_comb begin
    for (int unsigned w = 0; w < MAX_WAYS; w++) begin
      power_next.lookup[w] = state_next[w] == WAY_ON || (state_next[w] == WAY_DRAINING && !shutdown_next[w]);
      power_next.eligible[w] = state_next[w] == WAY_ON;
      power_next.shutdown[w] = shutdown_next[w];
    end
  end

  // Register one copy for each slice
  // Mark the copies keep, because synthesis merges equal registers and each copy is meant to be
  // placed near its slice.
  (* keep *) way_power_t [NUM_SLICES-1:0] copies_q;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        copies_q[s] <= '{lookup: '0, eligible: '0, shutdown: BUILT_WAYS};
      end else begin
        copies_q[s] <= power_next;
      end
    end
  end

  assign slice_power = copies_q;

  // Hand the leaving ways to the engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_start <= 1'b0;
      drain_ways  <= '0;
    end else begin
      drain_start <= start && leaving != '0;
      if (start) begin
        drain_ways <= leaving;
      end
    end
  end

  // Complete a transition once no way drains or wakes
  logic busy_q;

  assign done = busy_q && moving == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= start || (busy_q && !done);
    end
  end

  // Hold ready from the first cycle in which every way is on after reset
  logic all_on_next;

  always_comb begin
    all_on_next = 1'b1;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      all_on_next &= state_next[w] == WAY_ON;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= ready || all_on_next;
    end
  end

endmodule
