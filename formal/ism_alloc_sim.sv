// Allocator harness random testbench

module ism_alloc_sim
  import ism_pkg::*;
#(
    parameter int CYCLES = 20000,
    parameter int REPORT_EVERY = 5000
);

  logic                                  clk;
  logic                                  rst_n;
  logic   [             NUM_BANKS-1:0]  draining;
  logic                                  alloc_want;
  bank_t                                 alloc_bank;
  logic   [      NUM_FREE_REQUESTERS-1:0]  free_want;
  page_t  [      NUM_FREE_REQUESTERS-1:0]  free_page;
  logic   [      NUM_FREE_REQUESTERS-1:0]  free_head;
  logic                                  free_drain;
  logic   [             NUM_BANKS-1:0]  entry_take;
  logic   [             NUM_BANKS-1:0]  entry_answer;
  logic   [             NUM_BANKS-1:0]  list_grant;
  logic   [             NUM_BANKS-1:0]  chain_want;
  index_t [             NUM_BANKS-1:0]  chain_index;
  page_t  [             NUM_BANKS-1:0]  chain_next;

  ism_alloc_formal u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_draining   (draining),
      .i_alloc_want (alloc_want),
      .i_alloc_bank (alloc_bank),
      .i_free_want  (free_want),
      .i_free_page  (free_page),
      .i_free_head  (free_head),
      .i_free_drain (free_drain),
      .i_entry_take (entry_take),
      .i_entry_answer(entry_answer),
      .i_list_grant (list_grant),
      .i_chain_want (chain_want),
      .i_chain_index(chain_index),
      .i_chain_next (chain_next)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Pick a live page most of the time, so that frees are mostly accepted
  function automatic page_t pick_free_page();
    page_t page;
    page = page_t'($urandom);
    for (int attempt = 0; attempt < 4; attempt++) begin
      if (u_harness.live_r[page] === 1'b1) begin
        break;
      end
      page = page_t'($urandom);
    end
    return page;
  endfunction

  // Count what the environment made happen
  int unsigned pops;
  int unsigned frees;
  int unsigned resets;
  int unsigned list_pushes;
  int unsigned list_pops;
  int unsigned peak_live;

  always @(posedge clk) begin
    if (rst_n) begin
      pops += u_harness.alloc_valid ? 1 : 0;
      frees += $countones(u_harness.free_valid & u_harness.free_ready);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        list_pushes += list_push_count(bank);
        list_pops += list_pop_count(bank);
      end
      if ($countones(u_harness.live_r) > peak_live) begin
        peak_live = $countones(u_harness.live_r);
      end
    end
  end

  function automatic int list_push_count(int bank);
    return (u_harness.list_accept[bank] && u_harness.list_write[bank] &&
            !u_harness.list_null[bank]) ? 1 : 0;
  endfunction

  function automatic int list_pop_count(int bank);
    return (u_harness.list_accept[bank] && !u_harness.list_write[bank]) ? 1 : 0;
  endfunction

  // Drive the free inputs on the falling edge
  initial begin
    int unsigned alloc_rate;
    int unsigned free_rate;
    int unsigned grant_rate;

    pops = 0;
    frees = 0;
    resets = 0;
    list_pushes = 0;
    list_pops = 0;
    peak_live = 0;
    rst_n = 1'b0;
    draining = '0;
    alloc_want = 1'b0;
    alloc_bank = '0;
    free_want = '0;
    free_page = '0;
    free_head = '0;
    free_drain = 1'b0;
    entry_take = '0;
    entry_answer = '0;
    list_grant = '0;
    chain_want = '0;
    chain_index = '0;
    chain_next = '0;
    alloc_rate = 50;
    free_rate = 20;
    grant_rate = 80;

    $display("ism_alloc_sim: %0d cycles, %0d banks of %0d pages, cache depth %0d", CYCLES,
             NUM_BANKS, PAGES_PER_BANK, FREE_CACHE_DEPTH);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Change the traffic mix every few hundred cycles, so pools fill and drain
      if (cycle % 300 == 0) begin
        alloc_rate = $urandom_range(90, 5);
        free_rate  = $urandom_range(60, 5);
        grant_rate = $urandom_range(100, 20);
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

      if ($urandom_range(99, 0) < 2) begin
        draining = NUM_BANKS'($urandom);
      end
      alloc_want = $urandom_range(99, 0) < alloc_rate;
      alloc_bank = bank_t'($urandom);
      for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
        free_want[source] = $urandom_range(99, 0) < free_rate;
        free_page[source] = pick_free_page();
      end
      free_head  = NUM_FREE_REQUESTERS'($urandom);
      free_drain = $urandom_range(99, 0) < 5;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        entry_take[bank]   = $urandom_range(99, 0) < grant_rate;
        entry_answer[bank] = $urandom_range(99, 0) < grant_rate;
        list_grant[bank]  = $urandom_range(99, 0) < grant_rate;
        chain_want[bank]  = $urandom_range(99, 0) < 30;
        chain_index[bank] = index_t'($urandom);
        chain_next[bank]  = page_t'($urandom);
      end

      if ((cycle + 1) % REPORT_EVERY == 0) begin
        $display("ism_alloc_sim: cycle %0d, %0d pops, %0d frees, %0d list pushes, %0d list pops",
                 cycle + 1, pops, frees, list_pushes, list_pops);
      end
    end

    // Fail a run that never exercised the allocator, or its lists where the cache is smaller
    if (pops == 0 || frees == 0 || peak_live < NUM_PAGES / 2) begin
      $error("ism_alloc_sim: too little traffic (%0d pops, %0d frees, peak %0d live pages)", pops,
             frees, peak_live);
    end
    if (FREE_CACHE_DEPTH < PAGES_PER_BANK && (list_pushes == 0 || list_pops == 0)) begin
      $error("ism_alloc_sim: lists never used (%0d pushes, %0d pops)", list_pushes, list_pops);
    end
    $display("ism_alloc_sim: done, %0d pops, %0d frees, %0d list pushes, %0d list pops, %0d resets, peak %0d live pages",
             pops, frees, list_pushes, list_pops, resets, peak_live);
    $finish;
  end

endmodule
