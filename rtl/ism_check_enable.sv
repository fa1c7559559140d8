// Simulation check enable

module ism_check_enable (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_enable
);

  // Start low and set at the first clock with reset asserted, as state is random before it
  logic enable_r;

  initial enable_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b1;
    end
  end

  assign o_enable = enable_r;

endmodule
