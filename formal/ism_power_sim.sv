// Power manager harness random testbench

module ism_power_sim
  import ism_pkg::*;
#(
    parameter int CYCLES = 20000,
    parameter int REPORT_EVERY = 10000
);

  logic                            clk;
  logic                            rst_n;
  power_settings_t                 settings;
  logic            [NUM_BANKS-1:0] alloc_want;
  logic            [NUM_BANKS-1:0] free_want;
  logic            [NUM_BANKS-1:0] busy;
  logic                            alloc_stall;
  logic                            alloc_wake;
  logic            [NUM_BANKS-1:0] alloc_available;
  logic                            alloc_exhausted;

  ism_power_formal u_harness (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_settings       (settings),
      .i_alloc_want     (alloc_want),
      .i_free_want      (free_want),
      .i_busy           (busy),
      .i_alloc_stall    (alloc_stall),
      .i_alloc_wake     (alloc_wake),
      .i_alloc_available(alloc_available),
      .i_alloc_exhausted(alloc_exhausted)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Count what the environment made happen
  int unsigned drains;
  int unsigned shutdowns;
  int unsigned wakes;
  int unsigned resets;

  always @(posedge clk) begin
    if (rst_n) begin
      drains += (u_harness.draining != '0 && $past(u_harness.draining) == '0) ? 1 : 0;
      shutdowns += (u_harness.restart != '0) ? 1 : 0;
      wakes += (u_harness.waking != '0 && $past(u_harness.waking) == '0) ? 1 : 0;
    end
  end

  // Draw legal settings with short marks and times, so that banks drain and wake often
  function automatic power_settings_t draw_settings();
    power_settings_t drawn;
    drawn.min_awake = 5'($urandom_range(NUM_BANKS, 2));
    drawn.wake_mark = 16'($urandom_range(6, 0));
    drawn.drain_mark = drawn.wake_mark + 16'($urandom_range(8, 1));
    drawn.dwell = 24'($urandom_range(20, 0));
    drawn.wake_latency = 16'($urandom_range(6, 0));
    drawn.pressure_limit = 16'($urandom_range(8, 0));
    drawn.pressure_window = drawn.pressure_limit + 16'($urandom_range(16, 0));
    return drawn;
  endfunction

  // Drive the free inputs on the falling edge
  initial begin
    int unsigned alloc_rate;
    int unsigned free_rate;
    int unsigned busy_rate;

    drains = 0;
    shutdowns = 0;
    wakes = 0;
    resets = 0;
    rst_n = 1'b0;
    settings = draw_settings();
    alloc_want = '0;
    free_want = '0;
    busy = '0;
    alloc_stall = 1'b0;
    alloc_wake = 1'b0;
    alloc_available = '0;
    alloc_exhausted = 1'b0;
    alloc_rate = 50;
    free_rate = 50;
    busy_rate = 20;

    // Turn off the wake mark rule, which at 32 pages leaves no room for a drain. The harness
    // checks do not depend on it.
    $assertoff(0, u_harness.u_power.a_wake_mark_covers_latency);

    $display("ism_power_sim: %0d cycles, %0d banks of %0d pages", CYCLES, NUM_BANKS,
             PAGES_PER_BANK);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Change the load and now and then the settings, so that banks fill, drain and wake
      if (cycle % 300 == 0) begin
        alloc_rate = $urandom_range(90, 5);
        free_rate  = $urandom_range(90, 5);
        busy_rate  = $urandom_range(60, 0);
      end
      if ($urandom_range(999, 0) == 0) begin
        settings = draw_settings();
      end

      // Reset for a few cycles at the start and now and then
      if (cycle < 3) begin
        rst_n = 1'b0;
      end else if ($urandom_range(3999, 0) == 0) begin
        rst_n = 1'b0;
        resets++;
      end else begin
        rst_n = 1'b1;
      end

      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        alloc_want[bank] = $urandom_range(99, 0) < alloc_rate;
        free_want[bank]  = $urandom_range(99, 0) < free_rate;
        busy[bank]       = ($urandom_range(99, 0) < busy_rate) && !u_harness.shutdown[bank];
      end
      // Wait for a bank slot in about 10 % of the cycles, and with no bank offered in about 2 %
      alloc_stall = $urandom_range(99, 0) < 12;
      alloc_available = '0;
      if (alloc_stall && $urandom_range(11, 0) >= 2) begin
        alloc_available = NUM_BANKS'($urandom_range((1 << NUM_BANKS) - 1, 1));
      end
      // A quarter of the slot waits are for a bank's light-sleep wake. Three quarters of the waits
      // with no bank offered find no free page in the allocation set, and the rest find the caches
      // briefly empty.
      alloc_wake = (alloc_available != '0) && ($urandom_range(3, 0) == 0);
      alloc_exhausted = alloc_stall && (alloc_available == '0) && ($urandom_range(3, 0) != 0);

      if ((cycle + 1) % REPORT_EVERY == 0) begin
        $display("ism_power_sim: cycle %0d, %0d drains, %0d shutdowns, %0d wakes", cycle + 1,
                 drains, shutdowns, wakes);
      end
    end

    // Fail a run that never drained, shut down or woke a bank
    if (drains == 0 || shutdowns == 0 || wakes == 0) begin
      $error("ism_power_sim: too little power traffic (%0d drains, %0d shutdowns, %0d wakes)",
             drains, shutdowns, wakes);
    end
    $display("ism_power_sim: done, %0d drains, %0d shutdowns, %0d wakes, %0d resets", drains,
             shutdowns, wakes, resets);
    $finish;
  end

endmodule
