// Pipelined adder tree

module ism_admit_sum_tree #(
    parameter int LEAVES  = 4,
    parameter int LEAF_W  = 16,
    parameter int SUM_W   = 20,
    parameter int LATENCY = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [LEAVES-1:0][LEAF_W-1:0] i_leaf,
    output logic [ SUM_W-1:0]             o_sum
);

  // Register the leaves alone first, since they arrive late from the account update and the
  // per-queue subtract, and add groups of eight from registers after that
  localparam int FIRST_FAN = 1;
  localparam int FAN = 8;

  function automatic int level_fan(int level);
    return (level == 0) ? FIRST_FAN : FAN;
  endfunction

  function automatic int level_count(int level);
    int count;
    count = LEAVES;
    for (int step = 0; step < level; step++) begin
      count = (count + level_fan(step) - 1) / level_fan(step);
    end
    return count;
  endfunction

  // Refuse a latency too short for the leaf count
  if (level_count(LATENCY) != 1) begin : g_latency_check
    $error("%m: LATENCY too short for LEAVES");
  end

  for (genvar level = 0; level < LATENCY; level++) begin : g_level
    localparam int INPUTS = level_count(level);
    localparam int OUTPUTS = level_count(level + 1);
    localparam int LEVEL_FAN = level_fan(level);

    logic [ INPUTS-1:0][SUM_W-1:0] operand;
    logic [OUTPUTS-1:0][SUM_W-1:0] sum_nxt;
    logic [OUTPUTS-1:0][SUM_W-1:0] sum_r;

    if (level == 0) begin : g_leaves
      for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
        assign operand[leaf] = SUM_W'(i_leaf[leaf]);
      end
    end else begin : g_inner
      assign operand = g_level[level-1].sum_r;
    end

    // Add each group of operands
    always_comb begin
      for (int out = 0; out < OUTPUTS; out++) begin
        sum_nxt[out] = '0;
        for (int in = 0; in < INPUTS; in++) begin
          if (in / LEVEL_FAN == out) begin
            sum_nxt[out] = sum_nxt[out] + operand[in];
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sum_r <= '0;
      end else begin
        sum_r <= sum_nxt;
      end
    end
  end

  assign o_sum = g_level[LATENCY-1].sum_r[0];

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;
  logic [LATENCY-1:0] filled_r;
  logic [SUM_W-1:0] leaf_total;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else begin
      filled_r <= {filled_r[LATENCY-2:0], 1'b1};
    end
  end

  always_comb begin
    leaf_total = '0;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      leaf_total = leaf_total + SUM_W'(i_leaf[leaf]);
    end
  end

  a_sum_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      filled_r[LATENCY-1] |-> o_sum == $past(
      leaf_total, LATENCY
  ))
  else $error("%m: pipelined sum differs from the leaves it was taken from");
`endif

endmodule
