// SECDED decoder and corrector

module bw_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = bw_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    input  logic [CHECK_W-1:0] check,
    output logic [ DATA_W-1:0] data_out,
    output logic [CHECK_W-1:0] syndrome,
    output logic               single,
    output logic               double
);

  localparam bw_secded_pkg::columns_t COLUMNS = bw_secded_pkg::hsiao_columns(DATA_W, CHECK_W);

  logic [CHECK_W-1:0] expected;
  logic [ DATA_W-1:0] flip;
  logic               check_bit_error;

  bw_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data),
      .check(expected)
  );

  assign syndrome = expected ^ check;

  // Match the syndrome against every data column
  for (genvar bit_index = 0; bit_index < DATA_W; bit_index++) begin : g_match
    assign flip[bit_index] = syndrome == COLUMNS[bit_index][CHECK_W-1:0];
  end

  assign check_bit_error = $onehot(syndrome);
  assign data_out = data ^ flip;
  assign single = check_bit_error || (|flip);
  assign double = (|syndrome) && !single;

endmodule
