// Page audit harness random testbench

module ism_audit_sim
  import ism_pkg::*;
#(
    parameter int CYCLES = 20000,
    parameter int REPORT_EVERY = 10000
);

  logic                                     clk;
  logic                                     rst_n;
  logic   [NUM_BANKS-1:0]                   bank_awake;
  logic   [NUM_BANKS-1:0][BANK_COUNT_W-1:0] bump;
  logic                                     alloc_valid;
  page_t                                    alloc_page;
  logic                                     free_valid;
  page_t                                    free_page;
  logic   [NUM_BANKS-1:0]                   entry_valid;
  index_t [NUM_BANKS-1:0]                   entry_index;

  ism_audit_formal u_harness (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_bank_awake       (bank_awake),
      .i_bump             (bump),
      .i_alloc_valid      (alloc_valid),
      .i_alloc_page       (alloc_page),
      .i_alloc_epoch      (1'b0),
      .i_alloc_chained    (1'b1),
      .i_free_valid       (free_valid),
      .i_free_page        (free_page),
      .i_free_head        (1'b0),
      .i_entry_valid      (entry_valid),
      .i_entry_index      (entry_index),
      .i_free_count       (PAGE_COUNT_W'(NUM_PAGES)),
      .i_free_busy        (1'b0),
      .i_push_ready       (1'b1),
      .i_sweep_free_ready (1'b1),
      .i_sweep_timeout    (32'd0)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Count what the environment made happen
  int unsigned allocs;
  int unsigned frees;
  int unsigned double_allocs;
  int unsigned double_frees;
  int unsigned entries;
  int unsigned refused_entries;
  int unsigned sleeps;
  int unsigned resets;
  int unsigned over_total;

  always @(posedge clk) begin
    if (rst_n) begin
      allocs += alloc_valid ? 1 : 0;
      frees += free_valid ? 1 : 0;
      double_allocs += u_harness.double_alloc_irq_r ? 1 : 0;
      double_frees += u_harness.double_free_irq_r ? 1 : 0;
      entries += $countones(u_harness.entry_done);
      refused_entries += $countones(u_harness.entry_done & u_harness.entry_refused);
      over_total += (u_harness.allocated_count_r > PAGE_COUNT_W'(NUM_PAGES)) ? 1 : 0;
    end
  end

  // Pick a page whose shadow state matches the wish most of the time
  function automatic page_t pick_page(logic want_allocated);
    page_t page;
    page = page_t'($urandom);
    for (int attempt = 0; attempt < 6; attempt++) begin
      if (u_harness.allocated_r[page] === want_allocated) begin
        break;
      end
      page = page_t'($urandom);
    end
    return page;
  endfunction

  // Drive the free inputs on the falling edge
  initial begin
    int unsigned alloc_rate;
    int unsigned free_rate;
    int unsigned entry_rate;
    int unsigned fault_rate;

    allocs = 0;
    frees = 0;
    double_allocs = 0;
    double_frees = 0;
    entries = 0;
    refused_entries = 0;
    sleeps = 0;
    resets = 0;
    over_total = 0;
    rst_n = 1'b0;
    bank_awake = '1;
    alloc_valid = 1'b0;
    alloc_page = '0;
    free_valid = 1'b0;
    free_page = '0;
    entry_valid = '0;
    entry_index = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bump[bank] = BANK_COUNT_W'(PAGES_PER_BANK);
    end
    alloc_rate = 50;
    free_rate  = 50;
    entry_rate = 30;
    fault_rate = 10;

    $display("ism_audit_sim: %0d cycles, %0d pages", CYCLES, NUM_PAGES);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Change the traffic mix every few hundred cycles
      if (cycle % 200 == 0) begin
        alloc_rate = $urandom_range(90, 5);
        free_rate  = $urandom_range(90, 5);
        entry_rate = $urandom_range(80, 0);
        fault_rate = $urandom_range(30, 0);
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

      // Requests, a few of them faults on purpose
      alloc_valid = $urandom_range(99, 0) < alloc_rate;
      alloc_page  = pick_page($urandom_range(99, 0) < fault_rate);
      free_valid  = $urandom_range(99, 0) < free_rate;
      free_page   = pick_page($urandom_range(99, 0) >= fault_rate);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        entry_valid[bank] = $urandom_range(99, 0) < entry_rate;
        entry_index[bank] = index_t'($urandom);
      end

      // Wake a sleeping bank now and then, and put an unused one to sleep
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (!bank_awake[bank] && $urandom_range(49, 0) == 0) begin
          bank_awake[bank] = 1'b1;
        end else if (bank_awake[bank] && !u_harness.bank_used(
                bank
            ) && $urandom_range(
                9, 0
            ) == 0) begin
          bank_awake[bank] = 1'b0;
          sleeps++;
        end
      end

      // Keep the environment rules: drop what touches a busy page or a sleeping bank
      if (!bank_awake[page_bank(alloc_page)] || u_harness.page_busy(alloc_page)) begin
        alloc_valid = 1'b0;
      end
      if (!bank_awake[page_bank(
              free_page
          )] || u_harness.page_busy(
              free_page
          ) || (alloc_valid && (alloc_page == free_page))) begin
        free_valid = 1'b0;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (!bank_awake[bank] || u_harness.page_busy(
                {bank_t'(bank), entry_index[bank]}
            ) || (alloc_valid && (alloc_page == {bank_t'(bank), entry_index[bank]})) ||
                (free_valid && (free_page == {bank_t'(bank), entry_index[bank]}))) begin
          entry_valid[bank] = 1'b0;
        end
      end

      if ((cycle + 1) % REPORT_EVERY == 0) begin
        $display("ism_audit_sim: cycle %0d, %0d allocations, %0d frees, %0d entries", cycle + 1,
                 allocs, frees, entries);
      end
    end

    // Fail a run that never refused an allocation, a free or an entry, or never refused an
    // allocation with every page allocated
    if (double_allocs == 0 || double_frees == 0 || refused_entries == 0 || over_total == 0) begin
      $error(
          "ism_audit_sim: too few faults (%0d double allocations, %0d double frees, %0d refused entries, %0d cycles over the page total)",
          double_allocs, double_frees, refused_entries, over_total);
    end
    $display(
        "ism_audit_sim: done, %0d allocations, %0d frees, %0d entries, %0d double-allocation events, %0d double-free events, %0d refused entries, %0d sleeps, %0d resets, %0d cycles with more allocations taken than pages",
        allocs, frees, entries, double_allocs, double_frees, refused_entries, sleeps, resets,
        over_total);
    $finish;
  end

endmodule
