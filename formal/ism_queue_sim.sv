// Queue unit harness random testbench

module ism_queue_sim
  import ism_pkg::*;
#(
    parameter int CYCLES = 20000,
    parameter int REPORT_EVERY = 10000
);

  // Flush bound of the specification, with the cycles a flush may take to take effect
  localparam int FLUSH_EFFECT = 16;
  localparam int FLUSH_BASE = 32;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   open;
  settings_t                              settings;
  logic                                   enqueue_valid;
  frame_t                                 enqueue_frame;
  logic      [NUM_PORTS-1:0]              deq_valid;
  logic      [NUM_PORTS-1:0][CLASS_W-1:0] deq_class;
  logic      [NUM_PORTS-1:0]              walker_done;
  logic      [NUM_PORTS-1:0]              finish_want;
  logic                                   release_ready;
  logic                                   flush_start;
  queue_t                                 flush_queue;

  ism_queue_formal u_harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_open         (open),
      .i_settings     (settings),
      .i_enqueue_valid(enqueue_valid),
      .i_enqueue_frame(enqueue_frame),
      .i_deq_valid    (deq_valid),
      .i_deq_class    (deq_class),
      .i_walker_done  (walker_done),
      .i_finish_want  (finish_want),
      .i_release_ready(release_ready),
      .i_flush_start  (flush_start),
      .i_flush_queue  (flush_queue)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Count what the environment made happen
  int unsigned enqueues;
  int unsigned grants;
  int unsigned flushes;
  int unsigned removals;
  int unsigned releases;
  int unsigned resets;
  int          flush_slack;

  always @(posedge clk) begin
    if (rst_n) begin
      enqueues += u_harness.enqueue_take ? 1 : 0;
      grants += $countones(u_harness.walk_valid);
      removals += u_harness.flushed_valid ? 1 : 0;
      releases += u_harness.release_take ? 1 : 0;
      if (u_harness.flush_done) begin
        int allowed;
        flushes++;
        allowed = 4 * int'(u_harness.flush_removed) + FLUSH_BASE + FLUSH_EFFECT;
        if (allowed - int'(u_harness.flush_time_r) < flush_slack) begin
          flush_slack = allowed - int'(u_harness.flush_time_r);
        end
        if (int'(u_harness.flush_time_r) > allowed) begin
          $error("ism_queue_sim: flush of %0d copies took %0d cycles, above %0d",
                 u_harness.flush_removed, u_harness.flush_time_r, allowed);
        end
      end
    end
  end

  // Pick a head page that no frame holds
  function automatic page_t pick_head();
    page_t head;
    head = page_t'($urandom);
    for (int attempt = 0; attempt < 8; attempt++) begin
      if (u_harness.live_r[head] !== 1'b1) begin
        break;
      end
      head = page_t'($urandom);
    end
    return head;
  endfunction

  // Drive the free inputs on the falling edge
  initial begin
    int unsigned enqueue_rate;
    int unsigned deq_rate;
    int unsigned done_rate;
    int unsigned flush_rate;

    enqueues = 0;
    grants = 0;
    flushes = 0;
    removals = 0;
    releases = 0;
    resets = 0;
    flush_slack = 1 << 30;
    rst_n = 1'b0;
    open = 1'b1;
    settings = reset_settings();
    enqueue_valid = 1'b0;
    enqueue_frame = '0;
    deq_valid = '0;
    deq_class = '0;
    walker_done = '0;
    finish_want = '0;
    release_ready = 1'b1;
    flush_start = 1'b0;
    flush_queue = '0;
    enqueue_rate = 50;
    deq_rate = 50;
    done_rate = 30;
    flush_rate = 2;

    $display("ism_queue_sim: %0d cycles, %0d queues", CYCLES, NUM_QUEUES);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Change the traffic mix every few hundred cycles
      if (cycle % 300 == 0) begin
        enqueue_rate = $urandom_range(90, 5);
        deq_rate     = $urandom_range(100, 5);
        done_rate    = $urandom_range(60, 5);
        flush_rate   = $urandom_range(5, 0);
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

      open = $urandom_range(99, 0) < 97;
      enqueue_valid = $urandom_range(99, 0) < enqueue_rate;
      enqueue_frame = '0;
      enqueue_frame.head = pick_head();
      enqueue_frame.length = length_t'($urandom_range(1500, 1));
      enqueue_frame.stream = stream_t'($urandom);
      enqueue_frame.class_id = class_t'($urandom);
      enqueue_frame.src_port = port_t'($urandom_range(NUM_PORTS - 1, 0));
      enqueue_frame.port_map = port_map_t'($urandom_range((1 << NUM_PORTS) - 1, 1));
      for (int port = 0; port < NUM_PORTS; port++) begin
        deq_valid[port]   = $urandom_range(99, 0) < deq_rate;
        deq_class[port]   = CLASS_W'($urandom);
        walker_done[port] = $urandom_range(99, 0) < done_rate;
        finish_want[port] = $urandom_range(99, 0) < done_rate;
      end
      release_ready = $urandom_range(99, 0) < 80;
      flush_start   = $urandom_range(99, 0) < flush_rate;
      flush_queue   = queue_t'($urandom_range(NUM_QUEUES - 1, 0));

      // Keep the environment rules: drop a frame whose head is held or whose queues are full
      #1;
      if (!u_harness.enqueue_legal) begin
        enqueue_valid = 1'b0;
      end

      if ((cycle + 1) % REPORT_EVERY == 0) begin
        $display("ism_queue_sim: cycle %0d, %0d frames, %0d grants, %0d flushes removed %0d copies",
                 cycle + 1, enqueues, grants, flushes, removals);
      end
    end

    // Fail a run that never granted, flushed or released
    if (grants == 0 || removals == 0 || releases == 0) begin
      $error("ism_queue_sim: too little traffic (%0d grants, %0d removals, %0d releases)", grants,
             removals, releases);
    end
    $display(
        "ism_queue_sim: done, %0d frames, %0d grants, %0d flushes, %0d removals, %0d releases, least flush slack %0d cycles, %0d resets",
        enqueues, grants, flushes, removals, releases, flush_slack, resets);
    $finish;
  end

endmodule
