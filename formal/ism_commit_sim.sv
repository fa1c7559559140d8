// Pending commit harness random testbench

module ism_commit_sim
  import ism_pkg::*;
  import ism_csr_pkg::*;
#(
    parameter int CYCLES = 20000,
    parameter int REPORT_EVERY = 10000
);

  logic                        clk;
  logic                        rst_n;
  logic                        write;
  logic     [             7:0] word;
  word_t                       wdata;
  logic                        apply;
  logic                        cancel;
  setting_t                    candidate_use;
  logic                        candidate_valid;
  setting_t [  NUM_QUEUES-1:0] queue_depth;
  setting_t [  NUM_QUEUES-1:0] reservation;
  logic     [PAGE_COUNT_W-1:0] uncharged;

  ism_commit_formal u_harness (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_write          (write),
      .i_word           (word),
      .i_active         (1'b0),
      .i_wdata          (wdata),
      .i_strobe         (4'hF),
      .i_apply          (apply),
      .i_cancel         (cancel),
      .i_candidate_use  (candidate_use),
      .i_candidate_valid(candidate_valid),
      .i_queue_depth    (queue_depth),
      .i_reservation    (reservation),
      .i_uncharged      (uncharged)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Count what the environment made happen
  int unsigned pendings;
  int unsigned moves;
  int unsigned applied;
  int unsigned held_reports;
  int unsigned resets;

  always @(posedge clk) begin
    if (rst_n) begin
      pendings += (u_harness.pending && !$past(u_harness.pending)) ? 1 : 0;
      moves += (u_harness.pending && !$past(u_harness.pending) &&
                u_harness.new_size >= u_harness.old_size) ? 1 : 0;
      applied += u_harness.applied ? 1 : 0;
      held_reports += (u_harness.candidate_valid && u_harness.held &&
                       u_harness.stable_r >= 8'(u_harness.SCAN_WINDOW - 1)) ? 1 : 0;
    end
  end

  // Count cycles since the last reset
  int unsigned since_reset;

  always @(posedge clk) begin
    since_reset <= rst_n ? since_reset + 1 : 0;
  end

  // Drive the free inputs on the falling edge
  initial begin
    int unsigned hold_rate;

    pendings = 0;
    moves = 0;
    applied = 0;
    held_reports = 0;
    resets = 0;
    rst_n = 1'b0;
    write = 1'b0;
    word = '0;
    wdata = '0;
    apply = 1'b0;
    cancel = 1'b0;
    candidate_use = '0;
    candidate_valid = 1'b0;
    queue_depth = '0;
    reservation = '0;
    uncharged = '0;
    hold_rate = 80;

    $display("ism_commit_sim: %0d cycles, %0d queues", CYCLES, NUM_QUEUES);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      if (cycle % 200 == 0) begin
        hold_rate = $urandom_range(98, 50);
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

      // Lower or raise the shared size or a reservation and commit, while no commit is checked or
      // pending. Raise the drain mark above the wake mark after each reset, because the formal
      // build's reset drain mark of half a bank is below it and the commit check refuses that.
      write = !u_harness.locked && ($urandom_range(99, 0) < 5);
      if ($urandom_range(1, 0) == 0) begin
        word  = 8'(SETTING_SHARED_SIZE);
        wdata = 32'($urandom_range(NUM_PAGES, 0));
      end else begin
        word  = 8'h80 | 8'($urandom_range(NUM_QUEUES - 1, 0));
        wdata = 32'($urandom_range(NUM_PAGES / 4, 0));
      end
      if (!rst_n || since_reset < 2) begin
        write = rst_n && !u_harness.locked;
        word  = 8'(SETTING_DRAIN_MARK);
        wdata = 32'h0000_0200;
      end
      apply = $urandom_range(99, 0) < 3;
      cancel = $urandom_range(999, 0) == 0;
      candidate_valid = $urandom_range(99, 0) < 25;
      candidate_use = setting_t'($urandom_range(NUM_PAGES, 0));

      // Hold the scan inputs for runs of cycles
      if ($urandom_range(99, 0) >= hold_rate) begin
        for (int queue = 0; queue < NUM_QUEUES; queue++) begin
          queue_depth[queue] = setting_t'($urandom_range(NUM_PAGES, 0));
          reservation[queue] = setting_t'($urandom_range(8, 0));
        end
        uncharged = PAGE_COUNT_W'($urandom_range(NUM_PAGES, 0));
      end

      if ((cycle + 1) % REPORT_EVERY == 0) begin
        $display("ism_commit_sim: cycle %0d, %0d commits pending (%0d reservation moves), %0d applied",
                 cycle + 1, pendings, moves, applied);
      end
    end

    if (pendings == 0 || moves == 0 || applied == 0 || held_reports == 0) begin
      $error("ism_commit_sim: too little traffic (%0d pending, %0d moves, %0d applied, %0d held reports)",
             pendings, moves, applied, held_reports);
    end
    $display(
        "ism_commit_sim: done, %0d commits pending, %0d reservation moves, %0d applied, %0d reports after held inputs, %0d resets",
        pendings, moves, applied, held_reports, resets);
    $finish;
  end

endmodule
