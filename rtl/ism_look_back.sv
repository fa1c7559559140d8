// Look-back check enable

module ism_look_back #(
    parameter int DEPTH = 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_on
);

  typedef logic [$clog2(DEPTH + 1)-1:0] count_t;

  count_t count_r;

  // Count the edges since reset and hold at the depth
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (!o_on) begin
      count_r <= count_r + count_t'(1);
    end
  end

  assign o_on = (count_r == count_t'(DEPTH));

endmodule
