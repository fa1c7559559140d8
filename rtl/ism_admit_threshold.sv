// Shared threshold precompute

module ism_admit_threshold
  import ism_pkg::*;
#(
    parameter int SUM_W = SETTING_W + 8,
    parameter int THRESHOLD_W = SETTING_W + 7
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic           [      SUM_W-1:0] i_shared_use,
    input setting_t                         i_shared_limit,
    input class_profile_t [NUM_CLASSES-1:0] i_class_profile,

    // Per class, green then yellow
    output logic [NUM_CLASSES-1:0][1:0][THRESHOLD_W-1:0] o_threshold
);

  localparam int SHIFT_AMOUNT_W = SHIFT_W + 1;

  typedef logic [THRESHOLD_W-1:0] threshold_t;

  setting_t                          headroom;
  threshold_t [NUM_CLASSES-1:0][1:0] threshold_nxt;
  threshold_t [NUM_CLASSES-1:0][1:0] threshold_r;

  // Scale by 2^shift, dropping the fraction of a right shift
  function automatic threshold_t scale(setting_t value, alpha_shift_t shift);
    logic [SHIFT_AMOUNT_W-1:0] right;
    if (!shift[SHIFT_W-1]) begin
      return threshold_t'(value) << shift;
    end
    right = -{shift[SHIFT_W-1], shift};
    return threshold_t'(value) >> right;
  endfunction

  // Clamp S - U at zero
  always_comb begin
    headroom = '0;
    if (SUM_W'(i_shared_limit) > i_shared_use) begin
      headroom = setting_t'(SUM_W'(i_shared_limit) - i_shared_use);
    end
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      threshold_nxt[class_id][0] = scale(headroom, i_class_profile[class_id].green_shift);
      threshold_nxt[class_id][1] = scale(headroom, i_class_profile[class_id].yellow_shift);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      threshold_r <= '0;
    end else begin
      threshold_r <= threshold_nxt;
    end
  end

  assign o_threshold = threshold_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_full_pool_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      headroom == '0 |=> threshold_r == '0)
  else $error("%m: threshold above zero with no shared headroom");
`endif

endmodule
