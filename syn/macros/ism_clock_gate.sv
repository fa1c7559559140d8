// Clock-gate wrapper on the ASAP7 integrated clock gate

module ism_clock_gate (
  input  logic i_clk,
  input  logic i_enable,
  input  logic i_test_enable,
  output logic o_gclk
);

  ICGx1_ASAP7_75t_R u_gate (
    .CLK (i_clk),
    .ENA (i_enable),
    .SE  (i_test_enable),
    .GCLK(o_gclk)
  );

endmodule
