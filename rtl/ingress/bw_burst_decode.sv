// AXI burst decode

module bw_burst_decode
  import bw_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 8
) (
    input logic [ADDR_W-1:0] addr,
    input logic [AXI_LEN_W-1:0] len,
    input logic [AXI_SIZE_W-1:0] size,
    input logic [AXI_BURST_W-1:0] burst,
    output line_addr_t line,
    output logic [SLICE_W-1:0] slice,
    output logic [OFFSET_W-1:0] offset,
    output logic err,
    output byte_mask_t mask
);

  localparam int unsigned MAX_SIZE = 5;
  localparam int unsigned TOTAL_W = AXI_LEN_W + 1 + MAX_SIZE + 1;

  logic size_ok;
  logic [OFFSET_W-1:0] size_low;
  logic [OFFSET_W-1:0] aligned;
  logic [TOTAL_W-1:0] total;
  logic [TOTAL_W-1:0] incr_end;
  logic [OFFSET_W-1:0] wrap_base;
  logic incr_burst;
  logic wrap_burst;
  logic incr_ok;
  logic wrap_ok;
  logic [TOTAL_W-1:0] low;
  logic [TOTAL_W-1:0] high;

  assign line = addr[ADDR_W-1:OFFSET_W];
  assign offset = addr[OFFSET_W-1:0];
  assign slice = home_slice(line, NUM_SLICES);

  // Bytes per beat and the whole burst
  assign size_ok = size <= AXI_SIZE_W'(MAX_SIZE);
  assign size_low = OFFSET_W'((32'd1 << size) - 1);
  assign aligned = offset & ~size_low;
  assign total = (TOTAL_W'(len) + TOTAL_W'(1)) << size;

  // Treat a one-beat FIXED burst as INCR
  assign incr_burst = burst == BURST_INCR || (burst == BURST_FIXED && len == '0);
  assign wrap_burst = burst == BURST_WRAP;

  // Check that every byte stays inside the line
  assign incr_end = TOTAL_W'(aligned) + total;
  assign incr_ok = incr_burst && incr_end <= TOTAL_W'(LINE_BYTES);
  assign wrap_ok = wrap_burst && (len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15)
      && (offset & size_low) == '0 && total <= TOTAL_W'(LINE_BYTES);
  assign err = !(size_ok && (incr_ok || wrap_ok));

  // Mark the bytes the address sequence covers
  assign wrap_base = offset & ~OFFSET_W'(total - TOTAL_W'(1));
  assign low = wrap_burst ? TOTAL_W'(wrap_base) : TOTAL_W'(offset);
  assign high = wrap_burst ? TOTAL_W'(wrap_base) + total : incr_end;

  always_comb begin
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      mask[b] = TOTAL_W'(b) >= low && TOTAL_W'(b) < high;
    end
  end

endmodule
