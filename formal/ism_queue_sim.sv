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

  logic                                       clk;
  logic                                       rst_n;
  logic                                       open;
  settings_t                                  settings;
  logic                                       enqueue_valid;
  frame_t                                     enqueue_frame;
  logic          [NUM_PORTS-1:0]              deq_valid;
  logic          [NUM_PORTS-1:0][CLASS_W-1:0] deq_class;
  logic          [NUM_PORTS-1:0]              walker_done;
  logic          [NUM_PORTS-1:0]              finish_want;
  logic                                       release_ready;
  logic                                       flush_start;
  queue_t                                     flush_queue;
  writer_state_t [NUM_PORTS-1:0]              writer_state;
  length_t       [NUM_PORTS-1:0]              writer_limit;
  logic                                       writer_end_valid;
  writer_end_t                                writer_end;

  ism_queue_formal u_harness (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_open            (open),
      .i_settings        (settings),
      .i_enqueue_valid   (enqueue_valid),
      .i_enqueue_frame   (enqueue_frame),
      .i_deq_valid       (deq_valid),
      .i_deq_class       (deq_class),
      .i_walker_done     (walker_done),
      .i_finish_want     (finish_want),
      .i_release_ready   (release_ready),
      .i_flush_start     (flush_start),
      .i_flush_queue     (flush_queue),
      .i_writer_state    (writer_state),
      .i_writer_limit    (writer_limit),
      .i_writer_end_valid(writer_end_valid),
      .i_writer_end      (writer_end)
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
  int unsigned cut_through_frames;
  int unsigned writer_ends;
  int unsigned refused_answers;
  int unsigned bound_exports;
  int          flush_slack;

  always @(posedge clk) begin
    if (rst_n) begin
      enqueues += u_harness.enqueue_take ? 1 : 0;
      grants += $countones(u_harness.walk_valid);
      removals += u_harness.flushed_valid ? 1 : 0;
      releases += u_harness.release_take ? 1 : 0;
      cut_through_frames += (u_harness.enqueue_take && enqueue_frame.cut_through) ? 1 : 0;
      writer_ends += u_harness.end_take ? 1 : 0;
      bound_exports += u_harness.bound_limit_shown ? 1 : 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        refused_answers += (u_harness.walk_lone_valid[port] &&
                            u_harness.lone_refused_r[port][u_harness.LONE_DELAY-1]) ? 1 : 0;
      end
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

  // Pick a head page that no frame or writer holds
  function automatic logic head_held(page_t head);
    if (u_harness.live_r[head] === 1'b1) begin
      return 1'b1;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (writer_state[port].active && (writer_state[port].head == head)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic page_t pick_head();
    page_t head;
    head = page_t'($urandom);
    for (int attempt = 0; attempt < 8; attempt++) begin
      if (!head_held(head)) begin
        break;
      end
      head = page_t'($urandom);
    end
    return head;
  endfunction

  // Drive the cut-through writers as the write pipeline does: a writer starts on a free page
  // with the limit of its first cell, refuses copies while its frame is written, sends its end
  // once the queue unit has the frame, and is released in the cycle after the end is taken
  task automatic drive_writers(int unsigned start_rate, int unsigned end_rate);
    port_map_t released;
    if (!rst_n) begin
      writer_state     = '0;
      writer_end_valid = 1'b0;
      return;
    end

    // Release the writer whose end was taken at the last edge
    released = '0;
    if (u_harness.end_take_r) begin
      writer_state[writer_end.src_port].active = 1'b0;
      released[writer_end.src_port] = 1'b1;
      writer_end_valid = 1'b0;
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic logic ending = writer_end_valid && (writer_end.src_port == PORT_W'(port));
      if (!writer_state[port].active && !released[port]) begin
        // Start a writer on a page that no frame holds, not in the first cycle after a reset
        if ((u_harness.past_on_r === 1'b1) && ($urandom_range(99, 0) < start_rate)) begin
          automatic page_t head = pick_head();
          if (!head_held(head)) begin
            writer_state[port]        = writer_state_t'({$urandom, $urandom, $urandom});
            writer_state[port].active = 1'b1;
            writer_state[port].head   = head;
            writer_state[port].cut    = '0;
            writer_limit[port]        = length_t'($urandom_range(MAX_FRAME_LEN, 64));
          end
        end
      end else if (writer_state[port].active && !ending) begin
        automatic logic end_now = $urandom_range(99, 0) < end_rate;

        // Refuse a copy now and then
        if ($urandom_range(99, 0) < 3) begin
          writer_state[port].cut[$urandom_range(NUM_PORTS-1, 0)] = 1'b1;
        end

        // Send the end of a frame that the queue unit has taken
        if (!writer_end_valid && u_harness.ct_enqueued_r[port] && end_now) begin
          writer_end_valid = 1'b1;
          writer_end = writer_end_t'({$urandom, $urandom, $urandom, $urandom});
          writer_end.head = writer_state[port].head;
          writer_end.src_port = PORT_W'(port);
          writer_end.length = length_t'($urandom_range(writer_limit[port], 1));
          writer_end.cut = writer_state[port].cut |
              (u_harness.queue_cut_r[port] & port_map_t'($urandom));
          for (int dest = 0; dest < NUM_PORTS; dest++) begin
            writer_end.cut_cells[dest] = cell_count_t'($urandom_range(writer_limit[port] >> 6, 0));
          end
        end
      end
    end
  endtask

  // Drive the free inputs on the falling edge
  initial begin
    int unsigned enqueue_rate;
    int unsigned deq_rate;
    int unsigned done_rate;
    int unsigned flush_rate;
    int unsigned writer_rate;
    int unsigned writer_end_rate;

    enqueues = 0;
    grants = 0;
    flushes = 0;
    removals = 0;
    releases = 0;
    resets = 0;
    cut_through_frames = 0;
    writer_ends = 0;
    refused_answers = 0;
    bound_exports = 0;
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
    writer_state = '0;
    writer_limit = '0;
    writer_end_valid = 1'b0;
    writer_end = '0;
    enqueue_rate = 50;
    deq_rate = 50;
    done_rate = 30;
    flush_rate = 2;
    writer_rate = 10;
    writer_end_rate = 10;

    $display("ism_queue_sim: %0d cycles, %0d queues", CYCLES, NUM_QUEUES);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Change the traffic mix every few hundred cycles
      if (cycle % 300 == 0) begin
        enqueue_rate    = $urandom_range(90, 5);
        deq_rate        = $urandom_range(100, 5);
        done_rate       = $urandom_range(60, 5);
        flush_rate      = $urandom_range(5, 0);
        writer_rate     = $urandom_range(30, 0);
        writer_end_rate = $urandom_range(40, 2);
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

      drive_writers(writer_rate, writer_end_rate);

      open = $urandom_range(99, 0) < 97;
      enqueue_valid = $urandom_range(99, 0) < enqueue_rate;
      enqueue_frame = '0;
      enqueue_frame.head = pick_head();
      enqueue_frame.length = length_t'($urandom_range(1500, 1));
      enqueue_frame.stream = stream_t'($urandom);
      enqueue_frame.class_id = class_t'($urandom);
      enqueue_frame.src_port = port_t'($urandom_range(NUM_PORTS - 1, 0));
      enqueue_frame.port_map = port_map_t'($urandom_range((1 << NUM_PORTS) - 1, 1));

      // Enqueue the frame of an active writer that the queue unit does not have yet
      for (int port = 0; port < NUM_PORTS; port++) begin
        automatic logic take_frame = $urandom_range(99, 0) < 50;
        if (writer_state[port].active && !u_harness.ct_enqueued_r[port] && take_frame) begin
          enqueue_frame.cut_through = 1'b1;
          enqueue_frame.src_port    = PORT_W'(port);
          enqueue_frame.head        = writer_state[port].head;
          enqueue_frame.length      = '0;
        end
      end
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
      if (!u_harness.enqueue_legal || !u_harness.writer_enqueue_legal) begin
        enqueue_valid = 1'b0;
      end

      if ((cycle + 1) % REPORT_EVERY == 0) begin
        $display("ism_queue_sim: cycle %0d, %0d frames, %0d grants, %0d flushes removed %0d copies",
                 cycle + 1, enqueues, grants, flushes, removals);
      end
    end

    // Fail a run that never granted, flushed, released or took a writer's frame and end
    if (grants == 0 || removals == 0 || releases == 0) begin
      $error("ism_queue_sim: too little traffic (%0d grants, %0d removals, %0d releases)", grants,
             removals, releases);
    end
    if (cut_through_frames == 0 || writer_ends == 0 || refused_answers == 0 ||
        bound_exports == 0) begin
      $error(
          "ism_queue_sim: too little writer traffic (%0d cut-through frames, %0d ends, %0d refused answers, %0d bound exports)",
          cut_through_frames, writer_ends, refused_answers, bound_exports);
    end
    $display(
        "ism_queue_sim: done, %0d frames, %0d grants, %0d flushes, %0d removals, %0d releases, least flush slack %0d cycles, %0d resets",
        enqueues, grants, flushes, removals, releases, flush_slack, resets);
    $display(
        "ism_queue_sim: writers, %0d cut-through frames, %0d writer ends, %0d answers to refused copies, %0d cycles of bound exports",
        cut_through_frames, writer_ends, refused_answers, bound_exports);
    $finish;
  end

endmodule
