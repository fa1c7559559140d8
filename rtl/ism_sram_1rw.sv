// Single-port SRAM wrapper

module ism_sram_1rw #(
    parameter  int DEPTH       = 2048,
    parameter  int WIDTH       = 64,
    // Cycles after light sleep ends in which the macro takes no access
    parameter  int WAKE_CYCLES = 1,
    localparam int ADDR_W      = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_enable,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_light_sleep,
    input  logic              i_shutdown
);

  logic [WIDTH-1:0] mem        [DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic             shutdown_r;

`ifndef SYNTHESIS
  function automatic logic [WIDTH-1:0] lost_word();
`ifdef VERILATOR
    return WIDTH'({(WIDTH + 31) / 32{$urandom}});
`else
    return 'x;
`endif
  endfunction
`endif

  always_ff @(posedge i_clk) begin
    shutdown_r <= i_shutdown;
    if (i_enable && !i_light_sleep && !i_shutdown) begin
      if (i_write) begin
        mem[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem[i_addr];
      end
    end
`ifndef SYNTHESIS
    // Lose the contents and the read register at shutdown, and give unknown data for a read while
    // off. Verilator has no unknown value, so it gets random data there instead.
    if (i_shutdown && !shutdown_r) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        mem[entry] <= lost_word();
      end
      rdata_r <= lost_word();
    end
    if (i_enable && i_shutdown && !i_write) begin
      rdata_r <= lost_word();
    end
`endif
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  // Hold off checks for the first cycles, because the controls are random until the reset reaches them
  localparam int SETTLE_CYCLES = 16;

  int settle_count;

  initial settle_count = 0;

  always @(posedge i_clk) begin
    if (settle_count < SETTLE_CYCLES) begin
      settle_count <= settle_count + 1;
    end
  end

  a_no_access_light_sleep :
  assert property (@(posedge i_clk) disable iff (settle_count < SETTLE_CYCLES)
    i_enable |-> !i_light_sleep)
  else $error("%m: access while in light sleep");

  // Count the cycles out of light sleep before this one, up to the wake time. The macro starts
  // awake.
  int awake_cycles;

  initial awake_cycles = WAKE_CYCLES;

  always @(posedge i_clk) begin
    if (i_light_sleep) begin
      awake_cycles <= 0;
    end else if (awake_cycles < WAKE_CYCLES) begin
      awake_cycles <= awake_cycles + 1;
    end
  end

  a_no_access_waking :
  assert property (@(posedge i_clk) disable iff (settle_count < SETTLE_CYCLES)
    i_enable |-> (awake_cycles >= WAKE_CYCLES))
  else
    $error(
        "%m: access %0d cycles after light sleep, the macro needs %0d", awake_cycles, WAKE_CYCLES
    );

  a_no_access_shutdown :
  assert property (@(posedge i_clk) disable iff (settle_count < SETTLE_CYCLES)
    i_enable |-> !i_shutdown)
  else $error("%m: access to a shut-down macro");

  a_known_controls :
  assert property (@(posedge i_clk) disable iff (settle_count < SETTLE_CYCLES) !$isunknown(
      {i_enable, i_light_sleep, i_shutdown}
  ))
  else $error("%m: unknown memory control");
`endif

endmodule
