// SECDED encoder and decoder test bench

module secded_tb #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = bw_pkg::secded_check_w(DATA_W)
) (
    input  logic [ DATA_W-1:0] data,
    input  logic [ DATA_W-1:0] data_flip,
    input  logic [CHECK_W-1:0] check_flip,
    output logic [CHECK_W-1:0] check,
    output logic [ DATA_W-1:0] data_out,
    output logic [CHECK_W-1:0] syndrome,
    output logic               corrected,
    output logic               uncorrectable
);

  bw_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (data),
      .check(check)
  );

  bw_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data    (data ^ data_flip),
      .check   (check ^ check_flip),
      .data_out(data_out),
      .syndrome(syndrome),
      .single  (corrected),
      .double  (uncorrectable)
  );

endmodule
