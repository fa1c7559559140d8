// Light-sleep idle counter

module ism_light_sleep #(
    parameter int IDLE_W      = 16,
    parameter int AWAKE_LEAST = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Any access or request of this cycle, or a reason to stay awake
    input  logic              i_stay_awake,
    input  logic [IDLE_W-1:0] i_idle_setting,
    output logic              o_light_sleep,

    // Out of light sleep for at least AWAKE_LEAST cycles, this one included, and the same for the
    // next cycle
    output logic o_awake,
    output logic o_awake_next
);

  localparam int IDLE_SUM_W = IDLE_W + 1;
  localparam int AWAKE_W = $clog2(AWAKE_LEAST + 1);

  logic              sleep_r;
  logic              sleep_nxt;
  logic [IDLE_W-1:0] idle_count_r;
  logic [IDLE_W-1:0] idle_count_nxt;
  logic              idle_due;
  logic              stay_awake;

  // A setting of zero turns light sleep off, and also wakes a sleeping bank
  assign stay_awake = i_stay_awake || (i_idle_setting == '0);

  // Count idle cycles, saturating
  always_comb begin
    idle_count_nxt = idle_count_r;
    if (stay_awake) begin
      idle_count_nxt = '0;
    end else if (idle_count_r != '1) begin
      idle_count_nxt = idle_count_r + IDLE_W'(1);
    end
  end

  // Compare the registered count, so that only the stay-awake term comes from this cycle. The
  // count reaches the setting when one more idle cycle gets it there.
  assign idle_due = ({1'b0, idle_count_r} + IDLE_SUM_W'(1)) >= {1'b0, i_idle_setting};

  // Leave light sleep one cycle after a request
  always_comb begin
    sleep_nxt = sleep_r;
    if (stay_awake) begin
      sleep_nxt = 1'b0;
    end else if (idle_due) begin
      sleep_nxt = 1'b1;
    end
  end

  // Count the cycles out of light sleep up to AWAKE_LEAST. Reset leaves the macro awake, so the
  // count starts full.
  logic [AWAKE_W-1:0] awake_count_r;
  logic [AWAKE_W-1:0] awake_count_nxt;

  always_comb begin
    if (sleep_nxt) begin
      awake_count_nxt = '0;
    end else if (awake_count_r == AWAKE_W'(AWAKE_LEAST)) begin
      awake_count_nxt = awake_count_r;
    end else begin
      awake_count_nxt = awake_count_r + AWAKE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sleep_r       <= 1'b0;
      idle_count_r  <= '0;
      awake_count_r <= AWAKE_W'(AWAKE_LEAST);
    end else begin
      sleep_r       <= sleep_nxt;
      idle_count_r  <= idle_count_nxt;
      awake_count_r <= awake_count_nxt;
    end
  end

  assign o_light_sleep = sleep_r;
  assign o_awake       = (awake_count_r == AWAKE_W'(AWAKE_LEAST));
  assign o_awake_next  = (awake_count_nxt == AWAKE_W'(AWAKE_LEAST));

  // Check only after the first reset, as simulation starts from random state
  logic checks_on;

`ifndef SYNTHESIS
  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );
`else
  assign checks_on = 1'b1;
`endif

  // verilog_format: off
  // Enter only after the idle setting, and never with the setting at zero
  a_sleep_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !sleep_r ##1 sleep_r |-> ($past(i_idle_setting) != '0) &&
          (({1'b0, $past(idle_count_r)} + IDLE_SUM_W'(1)) >= {1'b0, $past(i_idle_setting)}))
  else $error("%m: light sleep entered before the idle setting");

  a_sleep_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (i_idle_setting == '0) |=> !sleep_r)
  else $error("%m: light sleep with the setting at zero");

  // Leave exactly one cycle after a request
  a_sleep_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_stay_awake |=> !sleep_r)
  else $error("%m: light-sleep exit took more than one cycle");

  // Count the edges since reset up to the longest look-back below. The checks that look back wait
  // for it, so that none of them compares a value from before a reset.
  localparam int LOOK_BACK = (AWAKE_LEAST > 2) ? AWAKE_LEAST - 1 : 1;

  // Unused when the wake takes one cycle, as no check then looks back
  /* verilator lint_off UNUSEDSIGNAL */
  logic look_back_on;
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  ism_look_back #(
      .DEPTH(LOOK_BACK)
  ) u_look_back (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (look_back_on)
  );
`else
  assign look_back_on = 1'b1;
`endif

  // Raise the awake flag exactly after AWAKE_LEAST cycles out of light sleep
  for (genvar back = 1; back < AWAKE_LEAST; back++) begin : g_awake_checks
    a_awake_after_exit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
        o_awake |-> !$past(sleep_r, back))
    else $error("%m: awake flag raised %0d cycles after light sleep", back);
  end

  a_awake_reached :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !sleep_r [* AWAKE_LEAST] |-> o_awake)
  else $error("%m: awake flag low after %0d cycles out of light sleep", AWAKE_LEAST);

  a_awake_in_sleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      sleep_r |-> !o_awake)
  else $error("%m: awake flag raised in light sleep");

  a_awake_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      1'b1 |=> (o_awake == $past(o_awake_next)))
  else $error("%m: awake flag differs from the one given for it a cycle earlier");

  // Restart the count on a request
  a_count_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_stay_awake |=> idle_count_r == '0)
  else $error("%m: idle count not restarted by a request");
  // verilog_format: on

endmodule
