// Link reclaim share harness random testbench

module ism_reclaim_share_sim
  import ism_pkg::*;
#(
    parameter int CYCLES = 20000,
    parameter int REPORT_EVERY = 10000
);

  logic                                           clk;
  logic                                           rst_n;
  page_t                                          watched_page;
  logic         [NUM_BANKS-1:0]                   bank_on;
  logic         [          7:0]                   reclaim_share;
  logic         [         15:0]                   light_sleep_idle;
  setting_t                                       scrub_interval;
  link_inject_t                                   inject;
  logic         [NUM_BANKS-1:0][BANK_COUNT_W-1:0] bump;
  logic                                           chain_valid;
  page_t                                          chain_page;
  page_t                                          chain_next;
  port_t                                          chain_tag;
  logic         [NUM_PORTS-1:0]                   walk_valid;
  page_t        [NUM_PORTS-1:0]                   walk_page;
  logic         [NUM_PORTS-1:0]                   walk_scheduled;
  logic         [NUM_BANKS-1:0]                   list_valid;
  logic         [NUM_BANKS-1:0]                   list_write;
  logic         [NUM_BANKS-1:0]                   list_null;
  index_t       [NUM_BANKS-1:0]                   list_index;
  page_t        [NUM_BANKS-1:0]                   list_wdata;
  logic                                           reclaim_valid;
  page_t                                          reclaim_page;
  logic                                           reclaim_busy;

  ism_reclaim_share_formal u_harness (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_watched_page    (watched_page),
      .i_bank_on         (bank_on),
      .i_reclaim_share   (reclaim_share),
      .i_light_sleep_idle(light_sleep_idle),
      .i_scrub_interval  (scrub_interval),
      .i_inject          (inject),
      .i_bump            (bump),
      .i_chain_valid     (chain_valid),
      .i_chain_page      (chain_page),
      .i_chain_next      (chain_next),
      .i_chain_tag       (chain_tag),
      .i_walk_valid      (walk_valid),
      .i_walk_page       (walk_page),
      .i_walk_scheduled  (walk_scheduled),
      .i_list_valid      (list_valid),
      .i_list_write      (list_write),
      .i_list_null       (list_null),
      .i_list_index      (list_index),
      .i_list_wdata      (list_wdata),
      .i_reclaim_valid   (reclaim_valid),
      .i_reclaim_page    (reclaim_page),
      .i_reclaim_busy    (reclaim_busy)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Count what the environment made happen
  int unsigned watched_reads;
  int unsigned longest_wait;
  int unsigned resets;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.watched && u_harness.served) begin
        watched_reads++;
        if (u_harness.wait_r + 1 > longest_wait) begin
          longest_wait = u_harness.wait_r + 1;
        end
      end
    end
  end

  // Keep a read until it is taken, as reclaim does
  logic held;

  always @(posedge clk) begin
    held <= rst_n && reclaim_valid && !u_harness.reclaim_ready;
  end

  // Draw the settings of one run, a share of 1 often
  task automatic draw_settings();
    reclaim_share = ($urandom_range(3, 0) == 0) ? 8'd1 : 8'($urandom_range(12, 1));
    light_sleep_idle = 16'($urandom_range(4, 0));
    scrub_interval = 16'($urandom_range(8, 0));
    watched_page   = page_t'($urandom);
  endtask

  // Drive the free inputs on the falling edge
  initial begin
    int unsigned walk_rate;
    int unsigned reclaim_rate;
    int unsigned busy_rate;

    watched_reads = 0;
    longest_wait = 0;
    resets = 0;
    rst_n = 1'b0;
    draw_settings();
    inject  = '0;
    bank_on = '1;
    // Mark every entry written, so that the scrubber reads the whole bank
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bump[bank] = BANK_COUNT_W'(PAGES_PER_BANK);
    end
    chain_valid = 1'b0;
    chain_page = '0;
    chain_next = '0;
    chain_tag = '0;
    walk_valid = '0;
    walk_page = '0;
    walk_scheduled = '0;
    list_valid = '0;
    list_write = '0;
    list_null = '0;
    list_index = '0;
    list_wdata = '0;
    reclaim_valid = 1'b0;
    reclaim_page = '0;
    reclaim_busy = 1'b0;
    walk_rate = 50;
    reclaim_rate = 50;
    busy_rate = 50;

    $display("ism_reclaim_share_sim: %0d cycles, %0d banks", CYCLES, NUM_BANKS);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Change the load every few hundred cycles, and the settings at each reset
      if (cycle % 250 == 0) begin
        walk_rate    = $urandom_range(100, 0);
        reclaim_rate = $urandom_range(90, 10);
        busy_rate    = $urandom_range(100, 0);
      end
      if (cycle < 3) begin
        rst_n = 1'b0;
      end else if ($urandom_range(1999, 0) == 0) begin
        rst_n = 1'b0;
        resets++;
        draw_settings();
      end else begin
        rst_n = 1'b1;
      end

      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        list_valid[bank] = $urandom_range(99, 0) < walk_rate / 2;
        list_write[bank] = $urandom_range(1, 0);
        list_null[bank]  = $urandom_range(3, 0) == 0;
        list_index[bank] = index_t'($urandom);
        list_wdata[bank] = page_t'($urandom);
        if (list_write[bank] && ({bank_t'(bank), list_index[bank]} == watched_page)) begin
          list_index[bank] = list_index[bank] + index_t'(1);
        end
        if ($urandom_range(99, 0) < 2) begin
          bank_on[bank] = $urandom_range(3, 0) != 0;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        walk_valid[port] = $urandom_range(99, 0) < walk_rate;
        walk_page[port] = page_t'($urandom);
        walk_scheduled[port] = $urandom_range(1, 0);
      end

      // Chain writes never name the watched page, and wait for ready
      chain_page = page_t'($urandom);
      if (chain_page == watched_page) begin
        chain_page = chain_page + page_t'(1);
      end
      chain_next = page_t'($urandom);
      chain_tag  = port_t'($urandom_range(NUM_PORTS - 1, 0));

      // Read the watched page often, only with reclaim busy in the cycle before, and keep its bank
      // on. Reclaim goes idle now and then, so that banks enter light sleep.
      if (!held) begin
        reclaim_valid = u_harness.reclaim_busy_r && ($urandom_range(99, 0) < reclaim_rate);
        reclaim_page  = ($urandom_range(1, 0) == 0) ? watched_page : page_t'($urandom);
      end
      reclaim_busy = reclaim_valid || ($urandom_range(99, 0) < busy_rate);
      bank_on[page_bank(watched_page)] = 1'b1;

      #1;
      chain_valid = ($urandom_range(99, 0) < walk_rate / 2) &&
          u_harness.chain_ready[page_bank(chain_page)];

      if ((cycle + 1) % REPORT_EVERY == 0) begin
        $display(
            "ism_reclaim_share_sim: cycle %0d, %0d reads of the watched page, longest wait %0d",
            cycle + 1, watched_reads, longest_wait);
      end
    end

    if (watched_reads == 0) begin
      $error("ism_reclaim_share_sim: the watched page was never read");
    end
    $display(
        "ism_reclaim_share_sim: done, %0d reads of the watched page, longest wait %0d, %0d resets",
        watched_reads, longest_wait, resets);
    $finish;
  end

endmodule
