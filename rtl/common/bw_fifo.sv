// Valid-ready FIFO

module bw_fifo #(
    parameter  int unsigned WIDTH        = 8,
    parameter  int unsigned DEPTH        = 2,
    parameter  bit          FALL_THROUGH = 1'b0,
    localparam int unsigned COUNT_W      = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  if (DEPTH < 1) begin : g_bad_depth
    $error("bw_fifo: DEPTH must be 1 or more");
  end

  logic [WIDTH-1:0] head;

  logic [WIDTH-1:0] storage[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic empty;
  logic bypass;
  logic push;
  logic pop;

  assign empty = count_q == '0;
  assign in_ready = count_q != FULL;
  assign count = count_q;

  // Read the oldest entry. The compare keeps the read inside the storage at any depth and folds into
  // the read select.
  assign head = 32'(read_ptr_q) < DEPTH ? storage[read_ptr_q] : '0;

  // Pass an input straight through while empty
  if (FALL_THROUGH) begin : g_fall_through
    assign bypass    = empty;
    assign out_valid = empty ? in_valid : 1'b1;
    assign out_data  = empty ? in_data : head;
  end else begin : g_registered
    assign bypass    = 1'b0;
    assign out_valid = !empty;
    assign out_data  = head;
  end

  // Store unless the bypass consumed it
  assign push = in_valid && in_ready && !(bypass && out_ready);
  assign pop  = out_valid && out_ready && !bypass;

  // Advance pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q == LAST ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q == LAST ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Write storage
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_ptr_q] <= in_data;
    end
  end

endmodule
