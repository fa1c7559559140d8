// Allocator bank harness random testbench

module ism_alloc_bank_sim
  import ism_pkg::*;
#(
    parameter int CYCLES = 20000,
    parameter int REPORT_EVERY = 10000
);

  logic   clk;
  logic   rst_n;
  logic   draining;
  logic   pop_want;
  logic   free_want;
  index_t free_index;
  logic   entry_take;
  logic   entry_answer;
  logic   list_grant;
  logic   chain_want;
  index_t chain_index;
  page_t  chain_next;

  ism_alloc_bank_formal u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_draining   (draining),
      .i_pop_want   (pop_want),
      .i_free_want  (free_want),
      .i_free_index (free_index),
      .i_entry_take (entry_take),
      .i_entry_answer(entry_answer),
      .i_list_grant (list_grant),
      .i_chain_want (chain_want),
      .i_chain_index(chain_index),
      .i_chain_next (chain_next)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Pick a live index most of the time, so that frees are mostly taken
  function automatic index_t pick_free_index();
    index_t index;
    index = index_t'($urandom);
    for (int attempt = 0; attempt < 4; attempt++) begin
      if (u_harness.live_r[index] === 1'b1) begin
        break;
      end
      index = index_t'($urandom);
    end
    return index;
  endfunction

  // Count what the environment made happen
  int unsigned pops;
  int unsigned frees;
  int unsigned resets;
  int unsigned list_pushes;
  int unsigned list_pops;

  always @(posedge clk) begin
    if (rst_n) begin
      pops += u_harness.pop ? 1 : 0;
      frees += u_harness.free_take ? 1 : 0;
      list_pushes += (u_harness.push_accept && u_harness.list_ready) ? 1 : 0;
      list_pops += (u_harness.pop_accept && u_harness.list_ready) ? 1 : 0;
    end
  end

  // Drive the free inputs on the falling edge
  initial begin
    int unsigned pop_rate;
    int unsigned free_rate;
    int unsigned grant_rate;

    pops = 0;
    frees = 0;
    resets = 0;
    list_pushes = 0;
    list_pops = 0;
    rst_n = 1'b0;
    draining = 1'b0;
    pop_want = 1'b0;
    free_want = 1'b0;
    free_index = '0;
    entry_take = 1'b0;
    entry_answer = 1'b0;
    list_grant = 1'b0;
    chain_want = 1'b0;
    chain_index = '0;
    chain_next = '0;
    pop_rate = 50;
    free_rate = 50;
    grant_rate = 80;

    $display("ism_alloc_bank_sim: %0d cycles, %0d pages, cache depth %0d", CYCLES, PAGES_PER_BANK,
             FREE_CACHE_DEPTH);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Change the traffic mix every few hundred cycles, so the bank fills and drains
      if (cycle % 200 == 0) begin
        pop_rate   = $urandom_range(90, 5);
        free_rate  = $urandom_range(90, 5);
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
        draining = $urandom_range(3, 0) == 0;
      end
      pop_want    = $urandom_range(99, 0) < pop_rate;
      free_want   = $urandom_range(99, 0) < free_rate;
      free_index  = pick_free_index();
      entry_take  = $urandom_range(99, 0) < grant_rate;
      entry_answer = $urandom_range(99, 0) < grant_rate;
      list_grant  = $urandom_range(99, 0) < grant_rate;
      chain_want  = $urandom_range(99, 0) < 30;
      chain_index = index_t'($urandom);
      chain_next  = page_t'($urandom);

      if ((cycle + 1) % REPORT_EVERY == 0) begin
        $display("ism_alloc_bank_sim: cycle %0d, %0d pops, %0d frees, %0d list pushes, %0d list pops",
                 cycle + 1, pops, frees, list_pushes, list_pops);
      end
    end

    // Fail a run that never exercised the bank, or its lists where the cache is smaller
    if (pops == 0 || frees == 0) begin
      $error("ism_alloc_bank_sim: too little traffic (%0d pops, %0d frees)", pops, frees);
    end
    if (FREE_CACHE_DEPTH < PAGES_PER_BANK && (list_pushes == 0 || list_pops == 0)) begin
      $error("ism_alloc_bank_sim: lists never used (%0d pushes, %0d pops)", list_pushes, list_pops);
    end
    $display("ism_alloc_bank_sim: done, %0d pops, %0d frees, %0d list pushes, %0d list pops, %0d resets",
             pops, frees, list_pushes, list_pops, resets);
    $finish;
  end

endmodule
