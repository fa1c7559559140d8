// Egress queues

module ism_queue
  import ism_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_open,
    // Only the class, backlog and length settings are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input settings_t i_settings,
    /* verilator lint_on UNUSEDSIGNAL */

    // Frames from the write pipeline
    input  logic   i_enqueue_valid,
    input  frame_t i_enqueue_frame,
    output logic   o_enqueue_ready,
    output logic   o_enqueue_backlog,

    // Cut-through writer ends
    input  logic        i_writer_end_valid,
    input  writer_end_t i_writer_end,
    output logic        o_writer_end_ready,
    output logic        o_writer_end_notify,
    output writer_end_t o_writer_end_notice,

    // Scheduler
    input  logic    [ NUM_PORTS-1:0]              i_deq_valid,
    input  logic    [ NUM_PORTS-1:0][CLASS_W-1:0] i_deq_class,
    output logic    [ NUM_PORTS-1:0]              o_deq_ready,
    output logic    [NUM_QUEUES-1:0]              o_q_nonempty,
    output length_t [NUM_QUEUES-1:0]              o_q_head_length,
    output logic    [NUM_QUEUES-1:0]              o_q_head_bound,

    // Walkers
    input  logic  [NUM_PORTS-1:0] i_walker_idle,
    output logic  [NUM_PORTS-1:0] o_walk_valid,
    output walk_t [NUM_PORTS-1:0] o_walk,
    output logic  [NUM_PORTS-1:0] o_walk_lone_valid,
    output logic  [NUM_PORTS-1:0] o_walk_lone,
    input  logic  [NUM_PORTS-1:0] i_finish_valid,
    input  page_t [NUM_PORTS-1:0] i_finish_head,
    input  logic  [NUM_PORTS-1:0] i_finish_aborted,
    output logic  [NUM_PORTS-1:0] o_finish_ready,

    // Releases to reclaim
    output logic     o_release_valid,
    output release_t o_release,
    input  logic     i_release_ready
);

  localparam int MACRO_W = BANK_W;
  localparam int DROP_COUNT_W = 32;

  typedef logic [PAGE_COUNT_W-1:0] count_t;

  // Queue state
  count_t      [  NUM_QUEUES-1:0] count_r;
  count_t      [  NUM_QUEUES-1:0] count_nxt;
  logic        [  NUM_QUEUES-1:0] linked_r;
  logic        [  NUM_QUEUES-1:0] linked_nxt;
  logic        [  NUM_QUEUES-1:0] single_r;
  logic        [  NUM_QUEUES-1:0] single_nxt;
  logic        [  NUM_QUEUES-1:0] queue_granted;
  logic        [  NUM_QUEUES-1:0] queue_placed;
  page_t       [  NUM_QUEUES-1:0] head_r;
  page_t       [  NUM_QUEUES-1:0] tail_r;
  copy_t       [  NUM_QUEUES-1:0] head_copy_r;
  copy_t       [  NUM_QUEUES-1:0] head_copy_nxt;
  logic        [  NUM_QUEUES-1:0] head_ready_r;
  logic        [  NUM_QUEUES-1:0] head_ready_nxt;
  logic        [  NUM_QUEUES-1:0] bound_r;
  logic        [  NUM_QUEUES-1:0] bound_nxt;

  // Dequeue
  queue_t      [   NUM_PORTS-1:0] port_queue;
  logic        [   NUM_PORTS-1:0] eligible;
  logic        [   NUM_PORTS-1:0] enqueue_block;
  logic                           grant_enable;
  logic                           grant_any;
  port_t                          grant_port;
  port_t                          grant_last_r;
  logic                           grant;
  queue_t                         grant_queue;

  // Grant operation for the frame state
  logic                           grant_op_valid_r;
  page_t                          grant_op_head_r;
  port_t                          grant_op_port_r;

  // Head fetch pipeline
  logic                           f0_valid_r;
  logic                           f0_fetch_r;
  queue_t                         f0_queue_r;
  port_t                          f0_port_r;
  page_t                          f0_entry_r;
  logic                           f1_valid_r;
  logic                           f1_fetch_r;
  queue_t                         f1_queue_r;
  port_t                          f1_port_r;
  page_t                          f1_entry_r;
  logic                           f2_valid_r;
  queue_t                         f2_queue_r;
  port_t                          f2_port_r;
  page_t                          f2_entry_r;
  logic                           f3_valid_r;
  queue_t                         f3_queue_r;
  port_t                          f3_port_r;
  page_t                          f3_entry_r;
  page_t                          fetched_next;
  copy_t                          fetched_copy;
  copy_t                          installed_copy;
  length_t                        install_length;
  logic                           install_aborted;
  logic                           install_bound;

  // Enqueue
  logic                           copy_valid;
  frame_t                         copy_frame;
  port_t                          copy_port;
  logic                           copy_first;
  logic                           copy_last;
  refcount_t                      copy_count;
  logic        [  NUM_QUEUES-1:0] copy_queue;
  queue_t                         enqueue_queue;
  logic                           enqueue_linked;
  logic                           enqueue_single;
  page_t                          enqueue_tail;
  copy_t                          enqueue_copy;
  logic                           enqueue_shared;
  logic                           enqueue_drop;
  logic                           enqueue_state;
  logic                           state_ok;
  logic                           desc_ok;
  logic                           record_ok;
  logic                           memory_ok;
  logic                           fire;
  logic                           place;
  logic        [DROP_COUNT_W-1:0] drop_count_r;

  // Pool
  logic                           alloc_valid;
  page_t                          alloc_entry;
  logic                           pool_empty;
  logic                           pool_room;
  logic                           pool_mem_valid;
  logic                           pool_mem_write;
  page_t                          pool_mem_entry;
  page_t                          pool_mem_wdata;
  logic                           pool_mem_grant;
  page_t                          pool_mem_rdata;
  logic        [PAGE_COUNT_W-1:0] pool_free_count;

  // Copy memories
  logic                           link_free;
  logic                           store_free;
  logic                           fix_valid;
  page_t                          fix_entry;
  copy_t                          fix_copy;
  logic                           fix_grant;

  // Cut-through records
  logic        [   NUM_PORTS-1:0] port_busy;
  logic                           notify;
  writer_end_t                    notice;
  logic                           end_state_valid;
  page_t                          end_state_head;
  logic                           end_state_aborted;
  logic                           end_state_ready;
  logic                           end_desc_valid;
  page_t                          end_desc_page;
  descriptor_t                    end_desc;

  // Frame state and release
  logic                           state_enqueue_ready;
  logic                           request_valid;
  page_t                          request_head;
  logic                           request_head_only;
  logic                           request_room;

  // Enqueue FIFO
  ism_queue_enqueue u_enqueue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_backlog_mark(i_settings.enqueue_backlog_mark),
      .i_frame_valid (i_enqueue_valid),
      .i_frame       (i_enqueue_frame),
      .o_frame_ready (o_enqueue_ready),
      .o_backlog     (o_enqueue_backlog),
      .o_copy_valid  (copy_valid),
      .o_copy_frame  (copy_frame),
      .o_copy_port   (copy_port),
      .o_copy_first  (copy_first),
      .o_copy_last   (copy_last),
      .o_copy_count  (copy_count),
      .o_copy_queue  (copy_queue),
      .i_copy_take   (fire)
  );

  // Pick one requesting port round robin
  assign grant_enable = i_open && pool_room;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_queue[port] = queue_of(PORT_W'(port), i_deq_class[port]);
      enqueue_block[port] = copy_valid && enqueue_single && (copy_port == PORT_W'(port)) &&
          (copy_frame.class_id == i_deq_class[port]);
      eligible[port] = i_deq_valid[port] && i_walker_idle[port] &&
          head_ready_r[port_queue[port]] && !enqueue_block[port];
    end
  end

  always_comb begin
    logic [2*NUM_PORTS-1:0] doubled;
    logic                   found;
    doubled    = {eligible, eligible};
    grant_port = '0;
    found      = 1'b0;
    for (int index = 0; index < 2 * NUM_PORTS; index++) begin
      if (doubled[index] && (index > int'(grant_last_r)) && !found) begin
        found      = 1'b1;
        grant_port = PORT_W'(index % NUM_PORTS);
      end
    end
    grant_any = found;
  end

  assign grant = grant_enable && grant_any;
  assign grant_queue = port_queue[grant_port];

  always_comb begin
    o_deq_ready = '0;
    if (grant) begin
      o_deq_ready[grant_port] = 1'b1;
    end
  end

  // Hand the cached head to the walker, with the final length if its writer ends now
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic ending;
      ending = notify && bound_r[port_queue[port]] &&
          (head_copy_r[port_queue[port]].src_port == notice.src_port);
      o_walk[port].copy = head_copy_r[port_queue[port]];
      if (ending) begin
        o_walk[port].copy.length  = notice.length;
        o_walk[port].copy.aborted = notice.aborted;
      end
      o_walk[port].class_id  = i_deq_class[port];
      o_walk[port].scheduled = i_settings.class_scheduled[i_deq_class[port]];
      o_walk[port].bound     = bound_r[port_queue[port]] && !ending;
    end
  end

  assign o_walk_valid   = o_deq_ready;

  // Enqueue one copy
  assign enqueue_queue  = queue_of(copy_port, copy_frame.class_id);
  // Select the copy's queue by the one-hot register from the FIFO, not by a decode of the copy
  assign enqueue_linked = ((linked_r & copy_queue) != '0);
  assign enqueue_single = ((single_r & copy_queue) != '0);

  always_comb begin
    enqueue_tail = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      enqueue_tail |= copy_queue[queue] ? tail_r[queue] : '0;
    end
  end
  assign enqueue_shared = (copy_count > refcount_t'(1)) || copy_frame.cut_through;
  assign enqueue_drop = !alloc_valid && pool_empty;
  assign enqueue_state = (copy_first && enqueue_shared) || enqueue_drop;
  assign enqueue_copy = '{
          head: copy_frame.head,
          length: copy_frame.length,
          stream: copy_frame.stream,
          src_port: copy_frame.src_port,
          cut_through: copy_frame.cut_through,
          shared: enqueue_shared,
          aborted: 1'b0
      };

  assign state_ok = !enqueue_state || state_enqueue_ready;
  assign desc_ok = !copy_first || !end_desc_valid ||
      (end_desc_page[MACRO_W-1:0] != copy_frame.head[MACRO_W-1:0]);
  assign record_ok = !copy_first || !copy_frame.cut_through || !port_busy[copy_frame.src_port];
  assign memory_ok = enqueue_drop ||
      (alloc_valid && (!enqueue_linked || (link_free && store_free)));
  assign fire = copy_valid && state_ok && desc_ok && record_ok && memory_ok;
  assign place = fire && !enqueue_drop;

  // Pool of copy entries
  ism_queue_copy_pool u_pool (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(alloc_valid),
      .o_alloc_entry(alloc_entry),
      .o_empty      (pool_empty),
      .i_alloc_take (place),
      .i_free_valid (f1_valid_r),
      .i_free_entry (f1_entry_r),
      .o_free_room  (pool_room),
      .o_mem_valid  (pool_mem_valid),
      .o_mem_write  (pool_mem_write),
      .o_mem_entry  (pool_mem_entry),
      .o_mem_wdata  (pool_mem_wdata),
      .i_mem_grant  (pool_mem_grant),
      .i_mem_rdata  (pool_mem_rdata),
      .o_free_count (pool_free_count)
  );

  // Copy payload and next-pointer memories
  ism_queue_copy_store u_store (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_fetch_next_valid(f0_valid_r && f0_fetch_r),
      .i_fetch_next_entry(f0_entry_r),
      .o_fetch_next      (fetched_next),
      .i_pool_valid      (pool_mem_valid),
      .i_pool_write      (pool_mem_write),
      .i_pool_entry      (pool_mem_entry),
      .i_pool_wdata      (pool_mem_wdata),
      .o_pool_grant      (pool_mem_grant),
      .o_pool_rdata      (pool_mem_rdata),
      .i_link_entry      (enqueue_tail),
      .o_link_free       (link_free),
      .i_link_valid      (place && enqueue_linked),
      .i_link_next       (alloc_entry),
      .i_fetch_copy_valid(f2_valid_r),
      .i_fetch_copy_entry(f2_entry_r),
      .o_fetch_copy      (fetched_copy),
      .i_fix_valid       (fix_valid),
      .i_fix_entry       (fix_entry),
      .i_fix_copy        (fix_copy),
      .o_fix_grant       (fix_grant),
      .i_store_entry     (alloc_entry),
      .o_store_free      (store_free),
      .i_store_valid     (place && enqueue_linked),
      .i_store_copy      (enqueue_copy)
  );

  // Cut-through records
  ism_queue_cut_through u_cut_through (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_copy_valid      (fire && copy_frame.cut_through),
      .i_copy_first      (copy_first),
      .i_copy_last       (copy_last),
      .i_copy_tracked    (place && enqueue_linked),
      .i_copy_port       (copy_port),
      .i_copy_entry      (alloc_entry),
      .i_copy_frame      (copy_frame),
      .o_port_busy       (port_busy),
      .i_writer_end_valid(i_writer_end_valid),
      .i_writer_end      (i_writer_end),
      .o_writer_end_ready(o_writer_end_ready),
      .o_notify          (notify),
      .o_notice          (notice),
      .o_state_valid     (end_state_valid),
      .o_state_head      (end_state_head),
      .o_state_aborted   (end_state_aborted),
      .i_state_ready     (end_state_ready),
      .o_desc_valid      (end_desc_valid),
      .o_desc_page       (end_desc_page),
      .o_desc            (end_desc),
      .i_install_valid   (f3_valid_r),
      .i_install_copy    (fetched_copy),
      .i_install_port    (f3_port_r),
      .o_install_length  (install_length),
      .o_install_aborted (install_aborted),
      .o_install_bound   (install_bound),
      .o_fix_valid       (fix_valid),
      .o_fix_entry       (fix_entry),
      .o_fix_copy        (fix_copy),
      .i_fix_grant       (fix_grant)
  );

  assign o_writer_end_notify = notify;
  assign o_writer_end_notice = notice;

  // Frame-state pipeline
  ism_queue_frame_state u_frame_state (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_grant_valid(grant_op_valid_r),
      .i_grant_head(grant_op_head_r),
      .i_grant_port(grant_op_port_r),
      .o_lone_valid(o_walk_lone_valid),
      .o_lone(o_walk_lone),
      .i_writer_valid(end_state_valid),
      .i_writer_head(end_state_head),
      .i_writer_aborted(end_state_aborted),
      .o_writer_ready(end_state_ready),
      .i_enqueue_pending(copy_valid && enqueue_state),
      .i_enqueue_valid(fire && enqueue_state),
      .i_enqueue_init(copy_first && enqueue_shared),
      .i_enqueue_direct(!enqueue_shared),
      .i_enqueue_head(copy_frame.head),
      .i_enqueue_refcount (copy_count + refcount_t'(copy_frame.cut_through) -
                         refcount_t'(enqueue_drop)),
      .i_enqueue_writing(copy_frame.cut_through),
      .o_enqueue_ready(state_enqueue_ready),
      .i_finish_valid(i_finish_valid),
      .i_finish_head(i_finish_head),
      .i_finish_aborted(i_finish_aborted),
      .o_finish_ready(o_finish_ready),
      .i_release_room(request_room),
      .o_release_valid(request_valid),
      .o_release_head(request_head),
      .o_release_head_only(request_head_only)
  );

  // Descriptors and releases
  ism_queue_release u_release (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_end_write_valid(end_desc_valid),
      .i_end_write_page(end_desc_page),
      .i_end_write_desc(end_desc),
      .i_frame_write_valid(fire && copy_first),
      .i_frame_write_page(copy_frame.head),
      .i_frame_write_desc(
      '{
          length: copy_frame.length,
          class_id: copy_frame.class_id,
          color: copy_frame.color,
          stream: copy_frame.stream,
          src_port: copy_frame.src_port,
          epoch: copy_frame.epoch
      }
      ),
      .i_request_valid(request_valid),
      .i_request_head(request_head),
      .i_request_head_only(request_head_only),
      .o_request_room(request_room),
      .o_release_valid(o_release_valid),
      .o_release(o_release),
      .i_release_ready(i_release_ready)
  );

  // Install a fetched head with its current length
  always_comb begin
    installed_copy         = fetched_copy;
    installed_copy.length  = install_length;
    installed_copy.aborted = install_aborted;
  end

  // Decode the granted queue from the port grant and its class, not from the encoded queue
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
        queue_granted[queue_of(PORT_W'(port), CLASS_W'(class_id))] = o_deq_ready[port] &&
            (i_deq_class[port] == CLASS_W'(class_id));
      end
    end
  end

  assign queue_placed = place ? copy_queue : '0;

  // Update the queues
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      logic granted;
      logic placed;
      granted = queue_granted[queue];
      placed  = queue_placed[queue];

      // Step the count by selecting a precomputed neighbour, keeping the adder off the decision
      unique case ({
        placed, granted
      })
        2'b10:   count_nxt[queue] = count_r[queue] + count_t'(1);
        2'b01:   count_nxt[queue] = count_r[queue] - count_t'(1);
        default: count_nxt[queue] = count_r[queue];
      endcase
      head_ready_nxt[queue] = head_ready_r[queue] && !granted;
      head_copy_nxt[queue]  = head_copy_r[queue];
      bound_nxt[queue]      = bound_r[queue];

      // Give a bound head its final length
      if (notify && bound_r[queue] && (head_copy_r[queue].src_port == notice.src_port)) begin
        head_copy_nxt[queue].length  = notice.length;
        head_copy_nxt[queue].aborted = notice.aborted;
        bound_nxt[queue]             = 1'b0;
      end

      if (placed && !enqueue_linked) begin
        head_copy_nxt[queue]  = enqueue_copy;
        head_ready_nxt[queue] = 1'b1;
        bound_nxt[queue]      = copy_frame.cut_through;
      end

      if (f3_valid_r && (f3_queue_r == QUEUE_W'(queue))) begin
        head_copy_nxt[queue]  = installed_copy;
        head_ready_nxt[queue] = 1'b1;
        bound_nxt[queue]      = install_bound;
      end
    end
  end

  // Keep empty and single flags beside the counts, so the enqueue decision reads no count
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      logic granted;
      logic placed;
      granted = queue_granted[queue];
      placed  = queue_placed[queue];
      unique case ({
        placed, granted
      })
        2'b10: begin
          linked_nxt[queue] = 1'b1;
          single_nxt[queue] = !linked_r[queue];
        end
        2'b01: begin
          linked_nxt[queue] = !single_r[queue];
          single_nxt[queue] = (count_r[queue] == count_t'(2));
        end
        default: begin
          linked_nxt[queue] = linked_r[queue];
          single_nxt[queue] = single_r[queue];
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r          <= '0;
      linked_r         <= '0;
      single_r         <= '0;
      head_ready_r     <= '0;
      bound_r          <= '0;
      grant_last_r     <= PORT_W'(NUM_PORTS - 1);
      grant_op_valid_r <= 1'b0;
      f0_valid_r       <= 1'b0;
      f1_valid_r       <= 1'b0;
      f2_valid_r       <= 1'b0;
      f3_valid_r       <= 1'b0;
      drop_count_r     <= '0;
    end else begin
      count_r          <= count_nxt;
      linked_r         <= linked_nxt;
      single_r         <= single_nxt;
      head_ready_r     <= head_ready_nxt;
      bound_r          <= bound_nxt;
      grant_op_valid_r <= grant && head_copy_r[grant_queue].shared;
      f0_valid_r       <= grant;
      f1_valid_r       <= f0_valid_r;
      f2_valid_r       <= f1_valid_r && f1_fetch_r;
      f3_valid_r       <= f2_valid_r;
      if (grant) begin
        grant_last_r <= grant_port;
      end
      if (fire && enqueue_drop && (drop_count_r != '1)) begin
        drop_count_r <= drop_count_r + DROP_COUNT_W'(1);
      end
    end
  end

  // Queue pointers and pipeline data
  always_ff @(posedge i_clk) begin
    head_copy_r     <= head_copy_nxt;
    grant_op_head_r <= head_copy_r[grant_queue].head;
    grant_op_port_r <= grant_port;
    f0_fetch_r      <= linked_r[grant_queue] && !single_r[grant_queue];
    f0_queue_r      <= grant_queue;
    f0_port_r       <= grant_port;
    f0_entry_r      <= head_r[grant_queue];
    f1_fetch_r      <= f0_fetch_r;
    f1_queue_r      <= f0_queue_r;
    f1_port_r       <= f0_port_r;
    f1_entry_r      <= f0_entry_r;
    f2_queue_r      <= f1_queue_r;
    f2_port_r       <= f1_port_r;
    f2_entry_r      <= fetched_next;
    f3_queue_r      <= f2_queue_r;
    f3_port_r       <= f2_port_r;
    f3_entry_r      <= f2_entry_r;
    if (place) begin
      tail_r[enqueue_queue] <= alloc_entry;
      if (!enqueue_linked) begin
        head_r[enqueue_queue] <= alloc_entry;
      end
    end
    if (f3_valid_r) begin
      head_r[f3_queue_r] <= f3_entry_r;
    end
  end

  // Exports
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      o_q_nonempty[queue]   = (count_r[queue] != '0);
      o_q_head_bound[queue] = head_ready_r[queue] && bound_r[queue];
      if (!head_ready_r[queue]) begin
        o_q_head_length[queue] = LEN_W'(MAX_FRAME_LEN);
      end else if (bound_r[queue]) begin
        o_q_head_length[queue] = i_settings.port_max_length[head_copy_r[queue].src_port];
      end else begin
        o_q_head_length[queue] = head_copy_r[queue].length;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Start checking at the first reset, because state is random before it
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_on <= 1'b1;
    end
  end

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(o_deq_ready))
  else $error("%m: more than one grant in a cycle");

  a_grant_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) (o_deq_ready != '0) |-> i_open)
  else $error("%m: grant while closed");

  a_grant_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    grant |-> (count_r[grant_queue] != '0) && head_ready_r[grant_queue])
  else $error("%m: grant of an empty queue");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    grant |-> i_deq_valid[grant_port] && i_walker_idle[grant_port])
  else $error("%m: grant without a request or an idle walker");

  a_install_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    f3_valid_r |-> !head_ready_r[f3_queue_r] && (count_r[f3_queue_r] != '0))
  else $error("%m: head installed twice");

  a_granted_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    queue_granted == (grant ? (NUM_QUEUES'(1) << grant_queue) : '0))
  else $error("%m: granted queue decode off the grant");

  a_copy_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    copy_valid |-> copy_queue == (NUM_QUEUES'(1) << enqueue_queue))
  else $error("%m: copy queue select off the copy's port and class");

  a_place_into_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    place && !enqueue_linked |-> !head_ready_r[enqueue_queue])
  else $error("%m: new head placed over a cached one");

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue_checks
    a_count_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) count_r[queue] <= count_t'(NUM_PAGES))
    else $error("%m: queue %0d count overflow", queue);

    a_count_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (linked_r[queue] == (count_r[queue] != '0)) && (single_r[queue] == (count_r[queue] == count_t'(1))))
    else $error("%m: queue %0d empty or single flag off its count", queue);
  end

  // Every entry is queued, in flight to the pool or free
  logic [PAGE_COUNT_W+QUEUE_W-1:0] entries_used;

  always_comb begin
    entries_used = (PAGE_COUNT_W + QUEUE_W)'(f0_valid_r) + (PAGE_COUNT_W + QUEUE_W)'(f1_valid_r);
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      entries_used = entries_used + (PAGE_COUNT_W + QUEUE_W)'(count_r[queue]);
    end
  end

  a_entries_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    entries_used + (PAGE_COUNT_W + QUEUE_W)'(pool_free_count) ==
        (PAGE_COUNT_W + QUEUE_W)'(NUM_PAGES))
  else $error("%m: copy entries lost or duplicated");

  // Each frame handed to the frame state is released once
  logic [NUM_PAGES-1:0] live_r;

  // The simulation-only map of live frames is wider than the replication limit
  /* verilator lint_off WIDTHCONCAT */
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      if (fire && copy_first && (enqueue_shared || enqueue_drop)) begin
        live_r[copy_frame.head] <= 1'b1;
      end
      if (o_release_valid && i_release_ready) begin
        live_r[o_release.head] <= 1'b0;
      end
    end
  end
  /* verilator lint_on WIDTHCONCAT */

  a_live_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    fire && copy_first && (enqueue_shared || enqueue_drop) |-> !live_r[copy_frame.head])
  else $error("%m: frame %0d tracked again before its release", copy_frame.head);

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_release_valid && i_release_ready |-> live_r[o_release.head])
  else $error("%m: frame %0d released without a live state", o_release.head);
`endif

endmodule
