// Single-port RAM checker

module bw_ram_1rw_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             shutdown,
    input logic             req,
    input logic [WIDTH-1:0] rdata
);

  // Judge requests from the eighth edge on
  // The RAM has no reset. Its users start from random state, and the first reset can take up to
  // four edges to reach them, so the first edges carry no meaning.
  logic [3:0] edge_seen_count = '0;
  logic checks_off;

  assign checks_off = edge_seen_count != 4'd8;

  always_ff @(posedge clk) begin
    edge_seen_count <= edge_seen_count + 4'(checks_off);
  end

  // A shut-down RAM takes no request
  a_no_request_in_shutdown :
  assert property (@(posedge clk) disable iff (checks_off) req |-> !shutdown);

  // A shut-down RAM reads zero. The array model floats its output meanwhile, so in four states an
  // unclamped output fails as unknown.
  a_read_zero_in_shutdown :
  assert property (@(posedge clk) disable iff (checks_off) shutdown |-> rdata == '0);

endmodule

bind bw_ram_1rw bw_ram_1rw_chk #(
    .WIDTH(WIDTH)
) u_bw_ram_1rw_chk (
    .clk     (clk),
    .shutdown(shutdown),
    .req     (req),
    .rdata   (rdata)
);
