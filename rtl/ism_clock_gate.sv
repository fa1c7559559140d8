// Integrated clock gate

module ism_clock_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test_enable,
    output logic o_gclk
);

  logic enable_latch;

  // Hold the enable through the high phase
  always_latch begin
    if (!i_clk) begin
      enable_latch = i_enable || i_test_enable;
    end
  end

  assign o_gclk = i_clk && enable_latch;

endmodule
