// SECDED encoder and decoder harness

module tb_secded #(
  parameter  int DATA_W  = 15,
  localparam int CHECK_W = ism_pkg::secded_check_bits(DATA_W)
) (
  input  logic [ DATA_W-1:0] i_data,
  output logic [CHECK_W-1:0] o_check,
  input  logic [ DATA_W-1:0] i_code_data,
  input  logic [CHECK_W-1:0] i_code_check,
  output logic [ DATA_W-1:0] o_data,
  output logic               o_corrected,
  output logic               o_uncorrectable
);

  ism_secded_encode #(
    .DATA_W(DATA_W)
  ) u_encode (
    .i_data (i_data),
    .o_check(o_check)
  );

  ism_secded_decode #(
    .DATA_W(DATA_W)
  ) u_decode (
    .i_data         (i_code_data),
    .i_check        (i_code_check),
    .o_data         (o_data),
    .o_corrected    (o_corrected),
    .o_uncorrectable(o_uncorrectable)
  );

endmodule
