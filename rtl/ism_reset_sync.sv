// Reset synchronizer

module ism_reset_sync #(
    parameter int STAGES = 2,
    parameter int INIT_CYCLES = 0,
    parameter bit STEP_ASSERT = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n,
    output logic o_open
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

  logic rst_n;

  assign rst_n = stage_r[STAGES-1];

  // Optionally take the assertion on the clock as well. An assertion that reaches the domain's
  // flops directly can fall within the setup and hold window of an edge, where each flop resolves
  // on its own and a shared load enable can load some flops and not others. The one stage has a
  // whole clock period to settle, and the domain is in reset from the second edge after the
  // assertion.
  if (STEP_ASSERT) begin : g_step_assert
    logic step_r;

    always_ff @(posedge i_clk) begin
      step_r <= rst_n;
    end

    assign o_rst_n = step_r;
  end else begin : g_async_assert
    assign o_rst_n = rst_n;
  end

  // Count the initialization cycles after the synchronized release
  if (INIT_CYCLES > 0) begin : g_init
    localparam int INIT_COUNT_W = $clog2(INIT_CYCLES + 1);

    logic [INIT_COUNT_W-1:0] init_count_r;
    logic [INIT_COUNT_W-1:0] init_count_nxt;
    logic                    init_done_r;
    logic                    init_done_nxt;

    always_comb begin
      init_count_nxt = init_count_r;
      init_done_nxt  = init_done_r;
      if (!init_done_r) begin
        init_count_nxt = init_count_r + INIT_COUNT_W'(1);
        init_done_nxt  = (init_count_r == INIT_COUNT_W'(INIT_CYCLES - 1));
      end
    end

    always_ff @(posedge i_clk) begin
      if (!o_rst_n) begin
        init_count_r <= '0;
        init_done_r  <= 1'b0;
      end else begin
        init_count_r <= init_count_nxt;
        init_done_r  <= init_done_nxt;
      end
    end

    assign o_open = init_done_r && o_rst_n;
  end else begin : g_no_init
    assign o_open = o_rst_n;
  end

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $error("ism_reset_sync needs at least two stages");
  end
`endif

endmodule
