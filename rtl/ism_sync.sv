// Multi-stage synchronizer

module ism_sync #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input  logic             i_clk,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  logic [STAGES-1:0][WIDTH-1:0] stage_r;

  // Shift through the stages; the chain carries no reset so a reset input can pass through it
  always_ff @(posedge i_clk) begin
    stage_r <= {stage_r[STAGES-2:0], i_d};
  end

  assign o_q = stage_r[STAGES-1];

  initial begin
    assert (STAGES >= 2)
    else $error("ism_sync needs at least two stages");
  end

endmodule
