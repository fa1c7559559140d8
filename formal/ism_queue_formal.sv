// Queue unit proof harness

module ism_queue_formal
  import ism_pkg::*;
#(
    parameter int SHADOW_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Environment choices
    input logic                                       i_open,
    input settings_t                                  i_settings,
    input logic                                       i_enqueue_valid,
    input frame_t                                     i_enqueue_frame,
    input logic          [NUM_PORTS-1:0]              i_deq_valid,
    input logic          [NUM_PORTS-1:0][CLASS_W-1:0] i_deq_class,
    input logic          [NUM_PORTS-1:0]              i_walker_done,
    input logic          [NUM_PORTS-1:0]              i_finish_want,
    input logic                                       i_release_ready,
    input logic                                       i_flush_start,
    input queue_t                                     i_flush_queue,
    input writer_state_t [NUM_PORTS-1:0]              i_writer_state,
    input length_t       [NUM_PORTS-1:0]              i_writer_limit,
    input logic                                       i_writer_end_valid,
    input writer_end_t                                i_writer_end
);

  localparam int SHADOW_PTR_W = $clog2(SHADOW_DEPTH);
  localparam int SHADOW_COUNT_W = $clog2(SHADOW_DEPTH + 1);
  localparam int FLUSH_TIME_W = 12;
  localparam int LONE_DELAY = 4;
  localparam int CELL_SHIFT = $clog2(CELL_BYTES);

  typedef logic [SHADOW_COUNT_W-1:0] shadow_count_t;

  // Queue unit ports
  logic                         enqueue_ready;
  logic                         enqueue_backlog;
  logic                         writer_end_ready;
  logic                         writer_end_notify;
  writer_end_t                  writer_end_notice;
  logic        [ NUM_PORTS-1:0] deq_ready;
  logic        [NUM_QUEUES-1:0] q_nonempty;
  length_t     [NUM_QUEUES-1:0] q_head_length;
  logic        [NUM_QUEUES-1:0] q_head_bound;
  logic        [ NUM_PORTS-1:0] walker_idle;
  logic        [ NUM_PORTS-1:0] walk_valid;
  walk_t       [ NUM_PORTS-1:0] walk;
  logic        [ NUM_PORTS-1:0] walk_lone_valid;
  logic        [ NUM_PORTS-1:0] walk_lone;
  logic        [ NUM_PORTS-1:0] finish_valid;
  page_t       [ NUM_PORTS-1:0] finish_head;
  logic        [ NUM_PORTS-1:0] finish_ready;
  logic                         release_valid;
  release_t                     release_out;
  logic        [          31:0] flush_status;
  logic                         flush_done;
  logic                         flushed_valid;
  queue_t                       flushed_queue;
  logic                         copy_pool_drop_valid;
  queue_t                       copy_pool_drop_queue;
  logic                         charge_return_valid;
  charge_t                      charge_return;
  logic                         flush_cut_valid;
  port_t                        flush_cut_src;
  port_t                        flush_cut_dest;
  page_t                        flush_cut_head;

  ism_queue u_queue (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_open                (i_open),
      .i_settings            (i_settings),
      .i_enqueue_valid       (i_enqueue_valid),
      .i_enqueue_frame       (i_enqueue_frame),
      .o_enqueue_ready       (enqueue_ready),
      .o_enqueue_backlog     (enqueue_backlog),
      .i_writer_state        (i_writer_state),
      .i_writer_limit        (i_writer_limit),
      .i_writer_end_valid    (i_writer_end_valid),
      .i_writer_end          (i_writer_end),
      .o_writer_end_ready    (writer_end_ready),
      .o_writer_end_notify   (writer_end_notify),
      .o_writer_end_notice   (writer_end_notice),
      .i_deq_valid           (i_deq_valid),
      .i_deq_class           (i_deq_class),
      .o_deq_ready           (deq_ready),
      .o_q_nonempty          (q_nonempty),
      .o_q_head_length       (q_head_length),
      .o_q_head_bound        (q_head_bound),
      .i_walker_idle         (walker_idle),
      .o_walk_valid          (walk_valid),
      .o_walk                (walk),
      .o_walk_lone_valid     (walk_lone_valid),
      .o_walk_lone           (walk_lone),
      .i_finish_valid        (finish_valid),
      .i_finish_head         (finish_head),
      .i_finish_aborted      ('0),
      .i_finish_cut          ('0),
      .i_finish_src          ('0),
      .i_finish_lone         ('0),
      .o_finish_ready        (finish_ready),
      .o_release_valid       (release_valid),
      .o_release             (release_out),
      .i_release_ready       (i_release_ready),
      .i_flush_start         (i_flush_start),
      .i_flush_queue         (i_flush_queue),
      .o_flush_status        (flush_status),
      .o_flush_done          (flush_done),
      .o_flushed_valid       (flushed_valid),
      .o_flushed_queue       (flushed_queue),
      .o_copy_pool_drop_valid(copy_pool_drop_valid),
      .o_copy_pool_drop_queue(copy_pool_drop_queue),
      .o_charge_return_valid (charge_return_valid),
      .o_charge_return       (charge_return),
      .o_flush_cut_valid     (flush_cut_valid),
      .o_flush_cut_src       (flush_cut_src),
      .o_flush_cut_dest      (flush_cut_dest),
      .o_flush_cut_head      (flush_cut_head)
  );

  // Copies of one accepted frame, one queue per destination port
  logic                       enqueue_take;
  logic      [NUM_QUEUES-1:0] enqueue_queues;
  refcount_t                  enqueue_copies;

  assign enqueue_take = i_enqueue_valid && enqueue_ready;

  always_comb begin
    enqueue_queues = '0;
    enqueue_copies = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_enqueue_frame.port_map[port]) begin
        enqueue_queues[queue_of(PORT_W'(port), i_enqueue_frame.class_id)] = 1'b1;
        enqueue_copies += refcount_t'(1);
      end
    end
  end

  // Grants and flush removals, by queue
  logic [NUM_QUEUES-1:0] grant_queues;
  logic [NUM_QUEUES-1:0] flush_queues;

  always_comb begin
    grant_queues = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (walk_valid[port]) begin
        grant_queues[queue_of(PORT_W'(port), i_deq_class[port])] = 1'b1;
      end
    end
    flush_queues = '0;
    if (flushed_valid) begin
      flush_queues[flushed_queue] = 1'b1;
    end
  end

  // Shadow queues of head tags, oldest first
  page_t         [NUM_QUEUES-1:0][SHADOW_DEPTH-1:0] shadow_r;
  shadow_count_t [NUM_QUEUES-1:0]                   shadow_count_r;

  always_ff @(posedge i_clk) begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      automatic page_t [SHADOW_DEPTH-1:0] tags = shadow_r[queue];
      automatic shadow_count_t count = shadow_count_r[queue];

      // Take the head, then append the new copy
      if ((grant_queues[queue] || flush_queues[queue]) && (count != '0)) begin
        for (int slot = 0; slot < SHADOW_DEPTH - 1; slot++) begin
          tags[slot] = tags[slot+1];
        end
        count = count - shadow_count_t'(1);
      end
      if (enqueue_take && enqueue_queues[queue] && (count != shadow_count_t'(SHADOW_DEPTH))) begin
        tags[count[SHADOW_PTR_W-1:0]] = i_enqueue_frame.head;
        count = count + shadow_count_t'(1);
      end
      shadow_r[queue] <= tags;
      shadow_count_r[queue] <= i_rst_n ? count : '0;
    end
  end

  // Shadow frames by head page: live until released or freed by a lone walker. A cut-through
  // frame is shared, because its writer holds a reference of its own.
  logic      [NUM_PAGES-1:0] live_r;
  logic      [NUM_PAGES-1:0] shared_r;
  refcount_t [NUM_PAGES-1:0] copies_r;

  // Walkers: a shared copy finishes through the frame state, another one just ends
  logic      [NUM_PORTS-1:0] walking_r;
  logic      [NUM_PORTS-1:0] walking_shared_r;
  page_t     [NUM_PORTS-1:0] walking_head_r;
  logic      [NUM_PORTS-1:0] finish_take;
  logic      [NUM_PORTS-1:0] walk_end;

  assign walker_idle = ~walking_r;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      finish_valid[port] = walking_r[port] && walking_shared_r[port] && i_finish_want[port];
      finish_head[port] = walking_head_r[port];
      finish_take[port] = finish_valid[port] && finish_ready[port];
      walk_end[port] = walking_r[port] && !walking_shared_r[port] && i_walker_done[port];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (walk_valid[port]) begin
        walking_head_r[port]   <= walk[port].copy.head;
        walking_shared_r[port] <= walk[port].copy.shared;
      end
    end
    if (!i_rst_n) begin
      walking_r <= '0;
    end else begin
      walking_r <= (walking_r & ~finish_take & ~walk_end) | walk_valid;
    end
  end

  // Flush removals name their queue only, so the removed copy is the oldest of that queue
  page_t flushed_head;
  logic  release_take;

  assign flushed_head = shadow_r[flushed_queue][0];
  assign release_take = release_valid && i_release_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      automatic logic [NUM_PAGES-1:0] live = live_r;
      automatic refcount_t [NUM_PAGES-1:0] copies = copies_r;

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (finish_take[port]) begin
          copies[walking_head_r[port]] = copies[walking_head_r[port]] - refcount_t'(1);
        end
        if (walk_end[port]) begin
          live[walking_head_r[port]] = 1'b0;
        end
      end
      if (flushed_valid) begin
        copies[flushed_head] = copies[flushed_head] - refcount_t'(1);
      end
      if (release_take) begin
        live[release_out.head] = 1'b0;
      end
      if (enqueue_take) begin
        live[i_enqueue_frame.head]   = 1'b1;
        copies[i_enqueue_frame.head] = enqueue_copies;
      end
      live_r   <= live;
      copies_r <= copies;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enqueue_take) begin
      shared_r[i_enqueue_frame.head] <= (enqueue_copies > refcount_t'(1)) ||
          i_enqueue_frame.cut_through;
    end
  end

  // Flush under way and its time since the start was taken
  logic                      flush_busy;
  queue_t                    flush_busy_queue;
  logic   [FLUSH_TIME_W-1:0] flush_time_r;
  logic   [            15:0] flush_removed;

  assign flush_busy       = flush_status[0];
  assign flush_busy_queue = queue_t'(flush_status[14:8]);
  assign flush_removed    = flush_status[31:16];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_flush_start && !flush_busy)) begin
      flush_time_r <= '0;
    end else if (flush_busy && (flush_time_r != '1)) begin
      flush_time_r <= flush_time_r + FLUSH_TIME_W'(1);
    end
  end

  // Checks
  logic order_ok;
  logic not_flushing_ok;
  logic one_grant_ok;
  logic flushed_ok;
  logic no_drop_ok;
  logic release_ok;
  logic nonempty_ok;
  logic flush_bound_ok;

  always_comb begin
    order_ok = 1'b1;
    not_flushing_ok = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic queue_t queue = queue_of(PORT_W'(port), i_deq_class[port]);
      if (walk_valid[port]) begin
        order_ok &= (shadow_count_r[queue] != '0) && (walk[port].copy.head == shadow_r[queue][0]) &&
            (walk[port].copy.shared == shared_r[shadow_r[queue][0]]);
        not_flushing_ok &= !(flush_busy && (flush_busy_queue == queue));
      end
    end
    one_grant_ok = $countones(walk_valid) <= 1;
    flushed_ok = !flushed_valid || (shadow_count_r[flushed_queue] != '0);
    no_drop_ok = !copy_pool_drop_valid;
    release_ok = !release_valid || (live_r[release_out.head] && (copies_r[release_out.head] == '0));
    nonempty_ok = 1'b1;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      nonempty_ok &= !q_nonempty[queue] || (shadow_count_r[queue] != '0);
    end
    flush_bound_ok = !flush_done || ({4'b0, flush_time_r} <= (16'(flush_removed) << 2) + 16'd32);
  end

  // Environment rules
  logic enqueue_legal;
  logic finish_legal;

  always_comb begin
    enqueue_legal = !i_enqueue_valid ||
        ((i_enqueue_frame.port_map != '0) && !live_r[i_enqueue_frame.head]);
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (i_enqueue_valid && enqueue_queues[queue]) begin
        enqueue_legal &= (shadow_count_r[queue] != shadow_count_t'(SHADOW_DEPTH));
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (walking_r[port] && (walking_head_r[port] == i_enqueue_frame.head)) begin
        enqueue_legal &= !i_enqueue_valid;
      end
    end
  end

  // Checks start once a reset has been seen
  logic reset_seen_r;
  logic checks_on;

  initial reset_seen_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  assign checks_on = reset_seen_r && i_rst_n;

  // Writer inputs of the last cycle
  logic                          past_on_r;
  writer_state_t [NUM_PORTS-1:0] writer_state_r;
  length_t       [NUM_PORTS-1:0] writer_limit_r;
  writer_end_t                   end_r;
  logic                          end_take;
  logic                          end_take_r;

  assign end_take = i_writer_end_valid && writer_end_ready;

  always_ff @(posedge i_clk) begin
    past_on_r      <= checks_on;
    writer_state_r <= i_writer_state;
    writer_limit_r <= i_writer_limit;
    end_r          <= i_writer_end;
    end_take_r     <= i_rst_n && end_take;
  end

  // Each writer's own frame as the queue unit has taken it, and the copies it cut
  logic      [NUM_PORTS-1:0] ct_enqueued_r;
  port_map_t [NUM_PORTS-1:0] queue_cut_r;

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic logic      enqueued = ct_enqueued_r[port];
      automatic port_map_t cut = queue_cut_r[port];
      if (enqueue_take && i_enqueue_frame.cut_through &&
          (i_enqueue_frame.src_port == PORT_W'(port))) begin
        enqueued = 1'b1;
      end
      if (flush_cut_valid && (flush_cut_src == PORT_W'(port)) &&
          (flush_cut_head == i_writer_state[port].head)) begin
        cut[flush_cut_dest] = 1'b1;
      end
      if (!i_rst_n || !i_writer_state[port].active) begin
        enqueued = 1'b0;
        cut      = '0;
      end
      ct_enqueued_r[port] <= enqueued;
      queue_cut_r[port]   <= cut;
    end
  end

  // Last writer end that the queue unit took from each writer, with its frame's limit. An
  // enqueue of its head page ends the frame.
  logic      [NUM_PORTS-1:0]                taken_r;
  page_t     [NUM_PORTS-1:0]                taken_head_r;
  port_map_t [NUM_PORTS-1:0]                taken_cut_r;
  length_t   [NUM_PORTS-1:0]                taken_limit_r;
  length_t   [NUM_PORTS-1:0][NUM_PORTS-1:0] taken_length_r;

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic logic take = end_take && (i_writer_end.src_port == PORT_W'(port));
      if (!i_rst_n) begin
        taken_r[port] <= 1'b0;
      end else if (take) begin
        taken_r[port] <= 1'b1;
      end else if (enqueue_take && (i_enqueue_frame.head == taken_head_r[port])) begin
        taken_r[port] <= 1'b0;
      end
      if (take) begin
        taken_head_r[port]  <= i_writer_end.head;
        taken_cut_r[port]   <= i_writer_end.cut;
        taken_limit_r[port] <= i_writer_limit[port];
        for (int dest = 0; dest < NUM_PORTS; dest++) begin
          taken_length_r[port][dest] <= i_writer_end.cut[dest] ?
              (length_t'(i_writer_end.cut_cells[dest]) << CELL_SHIFT) : i_writer_end.length;
        end
      end
    end
  end

  // Writer of the held end and of each enqueued frame
  writer_state_t end_writer;
  length_t       end_limit;
  writer_state_t enqueue_writer;
  logic          enqueue_ct_ok;

  always_comb begin
    end_writer     = '0;
    end_limit      = '0;
    enqueue_writer = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_writer_end.src_port == PORT_W'(port)) begin
        end_writer = i_writer_state[port];
        end_limit  = i_writer_limit[port];
      end
      if (i_enqueue_frame.src_port == PORT_W'(port)) begin
        enqueue_writer = i_writer_state[port];
      end
    end
  end

  // Enqueues that the writers allow, which the testbench keeps to
  logic writer_enqueue_legal;

  always_comb begin
    enqueue_ct_ok = enqueue_writer.active && (enqueue_writer.head == i_enqueue_frame.head) &&
        !ct_enqueued_r[i_enqueue_frame.src_port];
    writer_enqueue_legal = !i_enqueue_valid || !i_enqueue_frame.cut_through || enqueue_ct_ok;
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic logic own;
      own = i_enqueue_frame.cut_through && (i_enqueue_frame.src_port == PORT_W'(port));
      if (i_enqueue_valid && i_writer_state[port].active &&
          (i_writer_state[port].head == i_enqueue_frame.head) && !own) begin
        writer_enqueue_legal = 1'b0;
      end
    end
  end

  // Lone answers due for shared grants, and whether the writer had refused the copy
  logic [NUM_PORTS-1:0]                 grant_shared;
  logic [NUM_PORTS-1:0]                 grant_writer_cut;
  logic [NUM_PORTS-1:0]                 grant_refused;
  logic [NUM_PORTS-1:0][LONE_DELAY-1:0] lone_due_r;
  logic [NUM_PORTS-1:0][LONE_DELAY-1:0] lone_refused_r;
  logic [NUM_PORTS-1:0][LONE_DELAY-1:0] lone_writer_cut_r;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic page_t head = walk[port].copy.head;
      grant_shared[port]     = walk_valid[port] && walk[port].copy.shared;
      grant_writer_cut[port] = 1'b0;
      grant_refused[port]    = 1'b0;
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (walk[port].copy.src_port == PORT_W'(source)) begin
          grant_writer_cut[port] = i_writer_state[source].active &&
              (i_writer_state[source].head == head) && i_writer_state[source].cut[port];
          grant_refused[port] = grant_writer_cut[port] ||
              (taken_r[source] && (taken_head_r[source] == head) && taken_cut_r[source][port]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      lone_due_r[port] <= i_rst_n ? {lone_due_r[port][LONE_DELAY-2:0], grant_shared[port]} : '0;
      lone_refused_r[port] <= {lone_refused_r[port][LONE_DELAY-2:0], grant_refused[port]};
      lone_writer_cut_r[port] <= {lone_writer_cut_r[port][LONE_DELAY-2:0], grant_writer_cut[port]};
    end
  end

  // Writer checks
  logic lone_timing_ok;
  logic refused_lone_ok;
  logic refused_marked_ok;
  logic writer_cut_answered;
  logic bound_export_ok;
  logic bound_limit_shown;
  logic bound_final_shown;

  always_comb begin
    lone_timing_ok      = 1'b1;
    refused_lone_ok     = 1'b1;
    writer_cut_answered = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      lone_timing_ok &= (walk_lone_valid[port] == lone_due_r[port][LONE_DELAY-1]);
      refused_lone_ok &= !(walk_lone_valid[port] && walk_lone[port] &&
                           lone_refused_r[port][LONE_DELAY-1]);
      writer_cut_answered |= walk_lone_valid[port] && lone_writer_cut_r[port][LONE_DELAY-1];
    end
  end

  // A refused grant reaches the frame state marked cut a cycle later, read through the hierarchy
  // because the answer at the port comes after the bounded proof's depth
  always_comb begin
    refused_marked_ok = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (lone_due_r[port][0] && lone_refused_r[port][0]) begin
        refused_marked_ok &= u_queue.u_frame_state.i_grant_valid &&
            (u_queue.u_frame_state.i_grant_port == PORT_W'(port)) &&
            u_queue.u_frame_state.i_grant_cut;
      end
    end
  end

  // The exported head is the one the queue unit caches, read through the hierarchy. Until its
  // end is taken, its writer must still be active on it.
  always_comb begin
    bound_export_ok   = 1'b1;
    bound_limit_shown = 1'b0;
    bound_final_shown = 1'b0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      automatic copy_t head_copy = u_queue.u_heads.head_copy_r[queue];
      for (int source = 0; source < NUM_PORTS; source++) begin
        if (q_head_bound[queue] && (head_copy.src_port == PORT_W'(source))) begin
          if (taken_r[source] && (taken_head_r[source] == head_copy.head)) begin
            bound_export_ok &=
                (q_head_length[queue] == taken_length_r[source][queue/NUM_CLASSES]) &&
                (q_head_length[queue] <= taken_limit_r[source]);
            bound_final_shown = 1'b1;
          end else begin
            bound_export_ok &= i_writer_state[source].active &&
                (i_writer_state[source].head == head_copy.head) &&
                (q_head_length[queue] == i_writer_limit[source]);
            bound_limit_shown |= (q_head_length[queue] != '0);
          end
        end
      end
    end
  end

  // Assertions
`ifdef FORMAL
  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    if (checks_on) begin
      assume (enqueue_legal);
    end
  end

  always_comb begin
    if (checks_on) begin
      c_grant : cover (walk_valid != '0);
      c_shared_grant : cover (walk_valid[0] && walk[0].copy.shared);
      c_flush_removal : cover (flushed_valid);
      c_release : cover (release_valid);
      c_flush_done_copies : cover (flush_done && (flush_removed == 16'd2));
    end
  end

  always_comb begin
    if (checks_on) begin
      a_queue_order : assert (order_ok);
      a_queue_not_flushing : assert (not_flushing_ok);
      a_queue_one_grant : assert (one_grant_ok);
      a_queue_flushed : assert (flushed_ok);
      a_queue_no_drop : assert (no_drop_ok);
      a_queue_release : assert (release_ok);
      a_queue_nonempty : assert (nonempty_ok);
    end
  end
`else
  // Same checks as concurrent assertions for the simulator
  a_queue_order_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) order_ok)
  else $error("%m: grant out of order or of an empty queue");

  a_queue_not_flushing_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) not_flushing_ok)
  else $error("%m: grant of queue %0d while it is flushed", flush_busy_queue);

  a_queue_one_grant_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) one_grant_ok)
  else $error("%m: more than one grant in a cycle");

  a_queue_flushed_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) flushed_ok)
  else $error("%m: flush removal from empty queue %0d", flushed_queue);

  a_queue_no_drop_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) no_drop_ok)
  else $error("%m: copy dropped for queue %0d with the pool far from full", copy_pool_drop_queue);

  a_queue_release_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) release_ok)
  else $error("%m: frame %0d released before its copies ended or twice", release_out.head);

  a_queue_nonempty_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) nonempty_ok)
  else $error("%m: queue shows a frame the shadow does not hold");
`endif

  // Writer rules, each as the write pipeline keeps it at the queue unit's ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_writer_rules
    // A writer is released only in the cycle after the queue unit takes its end
    u_writer_release :
    assume property (@(posedge i_clk) disable iff (!checks_on)
        !past_on_r || (writer_state_r[port].active && !i_writer_state[port].active) ==
        (end_take_r && (end_r.src_port == PORT_W'(port))));

    // The head is set at the writer start and kept until the release
    u_writer_head :
    assume property (@(posedge i_clk) disable iff (!checks_on)
        !(past_on_r && writer_state_r[port].active && i_writer_state[port].active) ||
        (i_writer_state[port].head == writer_state_r[port].head));

    // Refusals are cleared at a writer start only, so a cut bit never falls during a frame
    u_writer_cut_rises :
    assume property (@(posedge i_clk) disable iff (!checks_on)
        !(past_on_r && writer_state_r[port].active && i_writer_state[port].active) ||
        ((writer_state_r[port].cut & ~i_writer_state[port].cut) == '0));

    // The limit is taken at a cut-through first cell, held at the pick while a writer is active
    u_writer_limit :
    assume property (@(posedge i_clk) disable iff (!checks_on)
        !(past_on_r && writer_state_r[port].active && i_writer_state[port].active) ||
        (i_writer_limit[port] == writer_limit_r[port]));
  end

  // A cut-through frame is enqueued once, from its first cell, while its writer is active, and no
  // other frame takes an active writer's head
  u_writer_enqueue :
  assume property (@(posedge i_clk) disable iff (!checks_on) writer_enqueue_legal);

  // The end is sent for the active writer's own frame once the queue unit has taken it
  u_writer_end_frame :
  assume property (@(posedge i_clk) disable iff (!checks_on)
      !i_writer_end_valid || (end_writer.active && (end_writer.head == i_writer_end.head) &&
      ct_enqueued_r[i_writer_end.src_port]));

  // The end is loaded after the last refusal and carries every refusal and the queue unit's cuts
  u_writer_end_cut :
  assume property (@(posedge i_clk) disable iff (!checks_on)
      !i_writer_end_valid || (((end_writer.cut & ~i_writer_end.cut) == '0) &&
      ((i_writer_end.cut & ~(end_writer.cut | queue_cut_r[i_writer_end.src_port])) == '0)));

  // A frame stays within the limit of its first beat, and a refused copy's cells are full ones
  // stored within it
  logic end_lengths_ok;

  always_comb begin
    end_lengths_ok = (i_writer_end.length <= end_limit);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (end_writer.cut[port]) begin
        end_lengths_ok &= (((LEN_W + 1)'(i_writer_end.cut_cells[port]) << CELL_SHIFT) <=
            (LEN_W + 1)'(end_limit));
      end
    end
  end

  u_writer_end_lengths :
  assume property (@(posedge i_clk) disable iff (!checks_on) !i_writer_end_valid || end_lengths_ok);

  // Checks of the writer inputs, read by the prover and the simulator alike
  a_queue_lone_timing :
  assert property (@(posedge i_clk) disable iff (!checks_on) lone_timing_ok)
  else $error("%m: lone answer not four cycles after a shared grant");

  a_queue_refused_not_lone :
  assert property (@(posedge i_clk) disable iff (!checks_on) refused_lone_ok)
  else $error("%m: copy refused under its writer answered lone");

  a_queue_refused_marked :
  assert property (@(posedge i_clk) disable iff (!checks_on) refused_marked_ok)
  else $error("%m: copy refused under its writer handed to the frame state unmarked");

  a_queue_bound_export :
  assert property (@(posedge i_clk) disable iff (!checks_on) bound_export_ok)
  else $error("%m: bound head exported with a length other than its limit or final length");

  c_writer_cut_grant :
  cover property (@(posedge i_clk) disable iff (!checks_on) writer_cut_answered);

  c_bound_limit :
  cover property (@(posedge i_clk) disable iff (!checks_on) bound_limit_shown);

  c_bound_final :
  cover property (@(posedge i_clk) disable iff (!checks_on) bound_final_shown);

endmodule
