// Reset synchronizer

module ism_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  logic [STAGES-1:0] stage_r;

  // Assert at once and release on the clock, so even a pulse between two edges resets the domain
  always_ff @(posedge i_clk or negedge i_rst_n) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], 1'b1};
    end
  end

  assign o_rst_n = stage_r[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $error("ism_reset_sync needs at least two stages");
  end
`endif

endmodule
