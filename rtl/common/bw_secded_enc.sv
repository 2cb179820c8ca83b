// SECDED encoder

module bw_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = bw_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    output logic [CHECK_W-1:0] check
);

  localparam bw_secded_pkg::columns_t COLUMNS = bw_secded_pkg::hsiao_columns(DATA_W, CHECK_W);

  if (DATA_W > bw_secded_pkg::MAX_DATA_W || CHECK_W > bw_secded_pkg::MAX_CHECK_W) begin : g_too_wide
    $error("bw_secded_enc: DATA_W above the code table size");
  end

  // Parity of the data bits in each check row
  for (genvar row = 0; row < CHECK_W; row++) begin : g_row
    logic [DATA_W-1:0] row_mask;
    for (genvar bit_index = 0; bit_index < DATA_W; bit_index++) begin : g_bit
      assign row_mask[bit_index] = COLUMNS[bit_index][row];
    end
    assign check[row] = ^(data & row_mask);
  end

endmodule
