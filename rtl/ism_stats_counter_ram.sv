// Statistics counter memory

module ism_stats_counter_ram #(
    parameter  int DEPTH     = 96,
    parameter  int DELTA_W   = 8,
    parameter  int COUNTER_W = 48,
    localparam int ADDR_W    = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Operation: add a delta, or clear; fresh treats the stored word as zero
    input logic               i_op_valid,
    input logic [ ADDR_W-1:0] i_op_addr,
    input logic [DELTA_W-1:0] i_op_delta,
    input logic               i_op_clear,
    input logic               i_op_fresh,

    // Value before the operation, in the third cycle after it is presented
    output logic [COUNTER_W-1:0] o_value
);

  localparam int SECTION_W = 16;
  localparam int SECTIONS = (COUNTER_W + SECTION_W - 1) / SECTION_W;
  localparam int WIDE_W = SECTIONS * SECTION_W;

  typedef logic [COUNTER_W-1:0] counter_t;
  typedef logic [SECTION_W-1:0] section_t;

  // Read stage
  logic                   read_valid_r;
  logic     [ ADDR_W-1:0] read_addr_r;
  logic     [DELTA_W-1:0] read_delta_r;
  logic                   read_clear_r;
  logic                   read_fresh_r;

  // Load stage, memory data arrives
  logic                   load_valid_r;
  logic     [ ADDR_W-1:0] load_addr_r;
  logic     [DELTA_W-1:0] load_delta_r;
  logic                   load_clear_r;
  counter_t               memory_data;
  counter_t               load_value;
  logic                   load_from_sum_r;
  logic                   load_from_written_r;
  logic                   load_from_memory_r;

  // Update stage, writes the new value
  logic                   update_valid_r;
  logic     [ ADDR_W-1:0] update_addr_r;
  logic     [DELTA_W-1:0] update_delta_r;
  logic                   update_clear_r;
  counter_t               update_old_r;
  counter_t               update_sum;
  counter_t               update_new;
  logic     [ WIDE_W-1:0] update_wide;
  logic     [ WIDE_W-1:0] sum_wide;
  logic     [SECTION_W:0] low_sum;

  // Written stage, the word the memory took at the last edge
  counter_t               written_value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r   <= 1'b0;
      load_valid_r   <= 1'b0;
      update_valid_r <= 1'b0;
    end else begin
      read_valid_r   <= i_op_valid;
      load_valid_r   <= read_valid_r;
      update_valid_r <= load_valid_r;
    end
  end

  // Data stages need no reset
  always_ff @(posedge i_clk) begin
    if (i_op_valid) begin
      read_addr_r  <= i_op_addr;
      read_delta_r <= i_op_delta;
      read_clear_r <= i_op_clear;
      read_fresh_r <= i_op_fresh;
    end
    if (read_valid_r) begin
      load_addr_r  <= read_addr_r;
      load_delta_r <= read_delta_r;
      load_clear_r <= read_clear_r;
    end
    if (load_valid_r) begin
      update_addr_r  <= load_addr_r;
      update_delta_r <= load_delta_r;
      update_clear_r <= load_clear_r;
      update_old_r   <= load_value;
    end
    if (update_valid_r) begin
      written_value_r <= update_new;
    end
  end

  ism_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(COUNTER_W)
  ) u_memory (
      .i_clk         (i_clk),
      .i_read_enable (read_valid_r),
      .i_read_addr   (read_addr_r),
      .o_read_data   (memory_data),
      .i_write_enable(update_valid_r),
      .i_write_addr  (update_addr_r),
      .i_write_data  (update_new)
  );

  // Choose the source of the loaded value a cycle ahead, from the stages that the read stage and
  // the two stages after it will reach, so that the sum of the update meets a single AND-OR
  // before the register. A cleared word forwards as zero, which no source gives.
  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      load_from_sum_r <= load_valid_r && (load_addr_r == read_addr_r) && !load_clear_r;
      load_from_written_r <= !(load_valid_r && (load_addr_r == read_addr_r)) && update_valid_r &&
          (update_addr_r == read_addr_r);
      load_from_memory_r  <= !(load_valid_r && (load_addr_r == read_addr_r)) &&
          !(update_valid_r && (update_addr_r == read_addr_r)) && !read_fresh_r;
    end
  end

  // Forward the two newer writes of the same word, which the memory read missed or met
  assign load_value = (load_from_sum_r ? update_sum : '0) | (load_from_written_r ? written_value_r : '0) |
      (load_from_memory_r ? memory_data : '0);

  // Add the delta; the counter wraps at 48 bits
  // The delta reaches the low section only. Each higher section takes its own increment when the
  // carry runs through every section below, which keeps the 48-bit carry chain off the
  // read-modify-write loop.
  assign update_wide = WIDE_W'(update_old_r);
  assign low_sum = {1'b0, update_wide[SECTION_W-1:0]} + (SECTION_W + 1)'(update_delta_r);

  always_comb begin
    logic     carry;
    section_t section;
    sum_wide[SECTION_W-1:0] = low_sum[SECTION_W-1:0];
    carry = low_sum[SECTION_W];
    for (int index = 1; index < SECTIONS; index++) begin
      section = update_wide[index*SECTION_W+:SECTION_W];
      sum_wide[index*SECTION_W+:SECTION_W] = carry ? section + section_t'(1) : section;
      carry = carry && (section == '1);
    end
  end

  assign update_sum = counter_t'(sum_wide);
  assign update_new = update_clear_r ? '0 : update_sum;

  assign o_value = update_old_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  initial begin
    assert (DELTA_W <= SECTION_W)
    else $error("%m: delta of %0d bits wider than the low section", DELTA_W);
  end

  a_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      update_valid_r |-> update_sum == update_old_r + COUNTER_W'(update_delta_r))
  else $error("%m: sectioned sum differs from the counter plus its delta");

  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_op_valid && i_op_clear |-> i_op_delta == '0)
  else $error("%m: clear carries a delta");

  a_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_op_valid |-> 32'(i_op_addr) < DEPTH)
  else $error("%m: operation on a word that does not exist");

  a_forward_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) load_valid_r |-> $onehot0(
      {load_from_sum_r, load_from_written_r, load_from_memory_r}
  ))
  else $error("%m: loaded value taken from two sources");

  a_old_value_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      update_valid_r |-> !$isunknown(
      update_old_r
  ))
  else $error("%m: counter update from an unknown value");
`endif

endmodule
