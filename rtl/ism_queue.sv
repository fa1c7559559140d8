// Egress queues

module ism_queue
  import ism_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_open,
    // Only the class and backlog settings are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input settings_t i_settings,
    /* verilator lint_on UNUSEDSIGNAL */

    // Frames from the write pipeline
    input  logic   i_enqueue_valid,
    input  frame_t i_enqueue_frame,
    output logic   o_enqueue_ready,
    output logic   o_enqueue_backlog,

    // Cut-through writers, with the copies that admission refused so far
    input writer_state_t [NUM_PORTS-1:0] i_writer_state,
    input length_t       [NUM_PORTS-1:0] i_writer_limit,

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
    // The frame state keeps no abort flag
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [NUM_PORTS-1:0] i_finish_aborted,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [NUM_PORTS-1:0] i_finish_cut,
    input  port_t [NUM_PORTS-1:0] i_finish_src,
    input  logic  [NUM_PORTS-1:0] i_finish_lone,
    output logic  [NUM_PORTS-1:0] o_finish_ready,

    // Released pages counted as uncharged, and the releases to reclaim
    output logic           o_release_count_valid,
    output release_pages_t o_release_count_pages,
    output logic           o_release_valid,
    output release_t       o_release,
    input  logic           i_release_ready,

    // Flush command and status
    input  logic          i_flush_start,
    input  queue_t        i_flush_queue,
    output logic   [31:0] o_flush_status,
    output logic          o_flush_done,
    output logic          o_flushed_valid,
    output queue_t        o_flushed_queue,

    // Copies dropped for lack of a copy entry
    output logic   o_copy_pool_drop_valid,
    output queue_t o_copy_pool_drop_queue,

    // Charges of flushed and dropped copies, back to admission
    output logic    o_charge_return_valid,
    output charge_t o_charge_return,

    // Cuts of copies that end while their writer is still active
    output logic  o_flush_cut_valid,
    output port_t o_flush_cut_src,
    output port_t o_flush_cut_dest,
    output page_t o_flush_cut_head,
    output logic  o_flush_cut_lone
);

  // Queue heads
  logic        [  NUM_QUEUES-1:0] head_ready;
  logic        [  NUM_QUEUES-1:0] head_installing;
  logic        [  NUM_QUEUES-1:0] head_arriving;
  copy_t       [  NUM_QUEUES-1:0] head_copy;
  logic        [  NUM_QUEUES-1:0] head_bound;
  logic        [  NUM_QUEUES-1:0] head_fetch;
  page_t       [  NUM_QUEUES-1:0] head_entry;
  page_t       [  NUM_QUEUES-1:0] tail;
  logic        [  NUM_QUEUES-1:0] linked_next;
  logic        [  NUM_QUEUES-1:0] single_next;

  // Grant
  logic                           grant_enable;
  logic                           grant;
  logic        [  NUM_QUEUES-1:0] grant_queues;
  queue_t                         grant_queue;
  port_t                          grant_port;
  page_t                          grant_head;
  logic                           grant_shared;
  logic                           grant_fetch;
  page_t                          grant_entry;

  // Grant operation for the frame state
  logic                           grant_op_valid_r;
  page_t                          grant_op_head_r;
  port_t                          grant_op_port_r;
  port_t                          grant_op_src_r;
  port_map_t                      grant_op_dest;
  logic                           grant_op_refused;

  // Head fetch
  logic                           fetch_next_valid;
  page_t                          fetch_next_entry;
  page_t                          fetched_next;
  logic                           fetch_copy_valid;
  page_t                          fetch_copy_entry;
  copy_t                          fetched_copy;
  logic                           install_valid;
  port_t                          install_port;
  copy_t                          install_copy;
  length_t                        install_length;
  logic                           install_aborted;
  logic                           install_bound;
  cell_count_t                    install_ingress_cells;
  cell_count_t                    install_charged_cells;
  logic                           install_cut;
  logic                           grant_op_cut_r;
  logic                           grant_cut;
  port_t                          grant_src;
  logic                           entry_free_valid;
  page_t                          entry_free;

  // Enqueue FIFO output
  logic                           copy_valid;
  frame_t                         copy_frame;
  port_t                          copy_port;
  logic                           copy_first;
  logic                           copy_last;
  refcount_t                      copy_count;
  logic        [  NUM_QUEUES-1:0] copy_queues;
  logic                           copy_take;

  // Placement
  logic                           fire;
  logic                           place;
  logic                           enqueue_drop;
  logic                           enqueue_shared;
  frame_t                         enqueue_frame;
  port_t                          enqueue_port;
  logic                           enqueue_first;
  logic                           enqueue_last;
  refcount_t                      enqueue_refcount;
  logic        [  NUM_QUEUES-1:0] enqueue_queues;
  logic                           enqueue_linked;
  page_t                          enqueue_tail;
  copy_t                          enqueue_copy;
  logic        [  NUM_QUEUES-1:0] enqueue_blocked;
  logic        [  NUM_QUEUES-1:0] enqueue_heading;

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
  logic        [   NUM_PORTS-1:0] port_busy_next;
  logic                           notify;
  writer_end_t                    notice;
  logic                           end_state_valid;
  page_t                          end_state_head;
  logic                           end_state_ready;
  logic                           end_accept;
  logic                           end_cut_pending;
  logic                           end_taken;
  logic                           end_slot_valid_r;
  logic                           end_slot_valid_nxt;
  writer_end_t                    end_slot_r;
  stamp_t                         end_stamp_r;
  logic                           end_desc_valid;
  // The frame state carries a frame's pages, so no descriptor is stored, and only the macro
  // of the writer end's descriptor write still holds back a first copy's placement
  /* verilator lint_off UNUSEDSIGNAL */
  page_t                          end_desc_page;
  descriptor_t                    end_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  // Flush
  queue_t                         flush_queue;
  logic        [  NUM_QUEUES-1:0] flush_grant_hold;
  logic        [  NUM_QUEUES-1:0] flush_place_hold;
  logic                           flush_walking;
  logic                           flush_grant_stall;
  logic                           flush_enqueue_hold;
  logic                           flush_state_first;
  logic                           flush_fetching;
  logic                           flush_detach;
  logic        [PAGE_COUNT_W-1:0] flush_count;
  page_t                          flush_head_entry;
  copy_t                          flush_head_copy;
  logic        [PAGE_COUNT_W-1:0] flush_entries;
  logic                           flush_next_valid;
  page_t                          flush_next_entry;
  logic                           flush_copy_valid;
  page_t                          flush_copy_entry;
  copy_t                          flush_lookup_copy;
  port_t                          flush_lookup_port;
  logic                           flush_lookup_bound;
  cell_count_t                    flush_lookup_cells;
  cell_count_t                    flush_lookup_ingress_cells;
  logic                           flush_remove;
  logic                           flush_free_valid;
  page_t                          flush_free_entry;
  logic                           flush_free_ready;
  logic                           flush_state_valid;
  page_t                          flush_state_head;
  logic                           flush_state_direct;
  logic                           flush_return_valid;
  charge_t                        flush_return;
  logic                           flush_return_ready;
  logic                           heads_next_valid;
  page_t                          heads_next_entry;
  logic                           heads_copy_valid;
  page_t                          heads_copy_entry;
  logic                           heads_free_valid;
  page_t                          heads_free_entry;
  logic                           store_fix_valid;

  // Copy-pool drops and owed charges
  logic                           drop_valid_r;
  queue_t                         drop_queue_r;
  logic                           drop_return_valid_r;
  charge_t                        drop_return_r;
  logic                           owed_valid;
  charge_t                        owed;
  logic                           owed_ready;
  logic                           charge_return_valid_nxt;
  charge_t                        charge_return_nxt;
  logic                           charge_return_valid_r;
  charge_t                        charge_return_r;

  // Cuts of ended copies, queued for the writer one a cycle
  localparam int CUT_DEPTH = 4;
  localparam int CUT_PTR_W = $clog2(CUT_DEPTH);
  localparam int CUT_COUNT_W = $clog2(CUT_DEPTH + 1);

  typedef struct packed {
    port_t src;
    port_t dest;
    page_t head;
    logic  lone;
  } cut_t;

  logic                          cut_room;
  logic        [  NUM_PORTS-1:0] finish_valid;
  logic        [  NUM_PORTS-1:0] finish_take;
  logic        [  NUM_PORTS-1:0] finish_held_r;
  page_t       [  NUM_PORTS-1:0] finish_head_r;
  logic        [  NUM_PORTS-1:0] finish_cut_r;
  port_t       [  NUM_PORTS-1:0] finish_src_r;
  logic        [  NUM_PORTS-1:0] finish_lone_r;
  stamp_t      [  NUM_PORTS-1:0] finish_stamp_r;
  logic        [  NUM_PORTS-1:0] finish_waiting_r;
  stamp_t      [  NUM_PORTS-1:0] finish_raised_r;
  logic                          walker_cut_valid;
  cut_t                          walker_cut;
  logic                          walker_cut_valid_r;
  port_t                         walker_cut_src_r;
  port_t                         walker_cut_dest_r;
  page_t                         walker_cut_head_r;
  logic                          flush_cut_push;
  logic                          drop_cut_push;
  cut_t                          flush_cut;
  cut_t                          drop_cut;
  cut_t                          cut_fifo_r          [CUT_DEPTH];
  logic        [  CUT_PTR_W-1:0] cut_read_r;
  logic        [  CUT_PTR_W-1:0] cut_write_r;
  logic        [CUT_COUNT_W-1:0] cut_count_r;
  logic        [CUT_COUNT_W-1:0] cut_count_nxt;
  logic        [  CUT_PTR_W-1:0] cut_slot_flush;
  logic        [  CUT_PTR_W-1:0] cut_slot_drop;
  logic        [  CUT_PTR_W-1:0] cut_slot_walker;
  logic                          cut_pop;

  // Frame state and release
  stamp_t                        cycle_r;
  logic                          release_hold;
  logic        [ NUM_QUEUES-1:0] shared_hold;
  logic                          init_needed;
  logic                          init_ready;
  logic                          state_enqueue_ready;
  logic                          drop_slot_valid_r;
  page_t                         drop_slot_head_r;
  logic                          drop_slot_direct_r;
  cell_count_t                   drop_slot_cells_r;
  stamp_t                        drop_slot_stamp_r;
  logic                          drop_slot_ready;
  logic                          flush_request;
  logic                          flush_ready;
  stamp_t                        flush_stamp;
  stamp_t                        flush_raised_r;
  logic                          flush_waiting_r;
  logic        [            1:0] request_valid;
  page_t       [            1:0] request_head;
  logic        [            1:0] request_head_only;
  cell_count_t [            1:0] request_cells;
  stamp_t      [            1:0] request_stamp;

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
      .o_copy_queue  (copy_queues),
      .i_copy_take   (copy_take)
  );

  // Look up, then place one copy
  ism_queue_place u_place (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_copy_valid    (copy_valid),
      .i_copy_frame    (copy_frame),
      .i_copy_port     (copy_port),
      .i_copy_first    (copy_first),
      .i_copy_last     (copy_last),
      .i_copy_count    (copy_count),
      .i_copy_queues   (copy_queues),
      .o_copy_take     (copy_take),
      .i_linked_next   (linked_next),
      .i_single_next   (single_next),
      .i_tail          (tail),
      .i_port_busy_next(port_busy_next),
      .i_queue_hold    (flush_place_hold),
      .i_alloc_valid   (alloc_valid),
      .i_alloc_entry   (alloc_entry),
      .i_pool_empty    (pool_empty),
      .i_link_free     (link_free),
      .i_store_free    (store_free),
      .i_state_ready   (state_enqueue_ready),
      .i_end_desc_valid(end_desc_valid),
      .i_end_desc_macro(end_desc_page[BANK_W-1:0]),
      .o_fire          (fire),
      .o_place         (place),
      .o_drop          (enqueue_drop),
      .o_shared        (enqueue_shared),
      .o_frame         (enqueue_frame),
      .o_port          (enqueue_port),
      .o_first         (enqueue_first),
      .o_last          (enqueue_last),
      .o_refcount      (enqueue_refcount),
      .o_queues        (enqueue_queues),
      .o_linked        (enqueue_linked),
      .o_tail          (enqueue_tail),
      .o_copy          (enqueue_copy),
      .o_blocked       (enqueue_blocked),
      .o_heading       (enqueue_heading)
  );

  // Dequeue grants. A head counts as arriving for the choice from the copy
  // about to be placed, not from its fire, to keep the fire off the choice.
  assign grant_enable  = i_open && pool_room;
  assign head_arriving = head_installing | enqueue_heading;

  ism_queue_grant u_grant (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (grant_enable),
      .i_stall          (flush_grant_stall),
      .i_class_scheduled(i_settings.class_scheduled),
      .i_deq_valid      (i_deq_valid),
      .i_deq_class      (i_deq_class),
      .o_deq_ready      (o_deq_ready),
      .i_head_ready     (head_ready),
      .i_head_arriving  (head_arriving),
      .i_head_blocked   (enqueue_blocked),
      .i_head_flushing  (flush_grant_hold | shared_hold),
      .i_head_copy      (head_copy),
      .i_head_bound     (head_bound),
      .i_head_fetch     (head_fetch),
      .i_head_entry     (head_entry),
      .i_notify         (notify),
      .i_notice         (notice),
      .i_walker_idle    (i_walker_idle),
      .o_walk_valid     (o_walk_valid),
      .o_walk           (o_walk),
      .o_grant_valid    (grant),
      .o_grant_queues   (grant_queues),
      .o_grant_queue    (grant_queue),
      .o_grant_port     (grant_port),
      .o_grant_head     (grant_head),
      .o_grant_shared   (grant_shared),
      .o_grant_fetch    (grant_fetch),
      .o_grant_entry    (grant_entry)
  );

  // Queue state and head fetch
  ism_queue_heads u_heads (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_writer_limit         (i_writer_limit),
      .i_end_valid            (end_slot_valid_r),
      .i_end                  (end_slot_r),
      .i_grant_valid          (grant),
      .i_grant_queues         (grant_queues),
      .i_grant_queue          (grant_queue),
      .i_grant_port           (grant_port),
      .i_grant_fetch          (grant_fetch),
      .i_grant_entry          (grant_entry),
      .i_place_valid          (place),
      .i_place_queues         (enqueue_queues),
      .i_place_linked         (enqueue_linked),
      .i_place_copy           (enqueue_copy),
      .i_place_entry          (alloc_entry),
      .i_place_heading        (enqueue_heading),
      .i_notify               (notify),
      .i_notice               (notice),
      .o_fetch_next_valid     (heads_next_valid),
      .o_fetch_next_entry     (heads_next_entry),
      .i_fetched_next         (fetched_next),
      .o_fetch_copy_valid     (heads_copy_valid),
      .o_fetch_copy_entry     (heads_copy_entry),
      .i_fetched_copy         (fetched_copy),
      .i_fix_write            (fix_grant),
      .i_fix_entry            (fix_entry),
      .i_fix_copy             (fix_copy),
      .o_install_valid        (install_valid),
      .o_install_port         (install_port),
      .o_install_copy         (install_copy),
      .i_install_length       (install_length),
      .i_install_aborted      (install_aborted),
      .i_install_bound        (install_bound),
      .i_install_ingress_cells(install_ingress_cells),
      .i_install_charged_cells(install_charged_cells),
      .i_install_cut          (install_cut),
      .o_free_valid           (heads_free_valid),
      .o_free_entry           (heads_free_entry),
      .o_head_ready           (head_ready),
      .o_head_installing      (head_installing),
      .o_head_copy            (head_copy),
      .o_head_bound           (head_bound),
      .o_head_fetch           (head_fetch),
      .o_head_entry           (head_entry),
      .o_tail                 (tail),
      .o_linked_next          (linked_next),
      .o_single_next          (single_next),
      .o_q_nonempty           (o_q_nonempty),
      .o_q_head_length        (o_q_head_length),
      .o_q_head_bound         (o_q_head_bound),
      .i_flush_queue          (flush_queue),
      .i_flush_detach         (flush_detach),
      .o_flush_fetching       (flush_fetching),
      .o_flush_count          (flush_count),
      .o_flush_head           (flush_head_entry),
      .o_flush_copy           (flush_head_copy),
      .i_pool_free_count      (pool_free_count),
      .i_flush_entries        (flush_entries)
  );

  // Flush of one queue
  ism_queue_flush u_flush (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_start               (i_flush_start),
      .i_start_queue         (i_flush_queue),
      .o_status              (o_flush_status),
      .o_done                (o_flush_done),
      .o_queue               (flush_queue),
      .o_grant_hold          (flush_grant_hold),
      .o_place_hold          (flush_place_hold),
      .o_walking             (flush_walking),
      .o_grant_stall         (flush_grant_stall),
      .o_enqueue_hold        (flush_enqueue_hold),
      .o_state_first         (flush_state_first),
      .i_fetching            (flush_fetching),
      .o_detach              (flush_detach),
      .i_count               (flush_count),
      .i_head_entry          (flush_head_entry),
      .i_head_copy           (flush_head_copy),
      .o_entries             (flush_entries),
      .i_next_busy           (heads_next_valid),
      .o_next_valid          (flush_next_valid),
      .o_next_entry          (flush_next_entry),
      .i_fetched_next        (fetched_next),
      .i_copy_busy           (heads_copy_valid),
      .o_copy_valid          (flush_copy_valid),
      .o_copy_entry          (flush_copy_entry),
      .i_fetched_copy        (fetched_copy),
      .o_lookup_copy         (flush_lookup_copy),
      .o_lookup_port         (flush_lookup_port),
      .i_lookup_bound        (flush_lookup_bound),
      .i_lookup_cells        (flush_lookup_cells),
      .i_lookup_ingress_cells(flush_lookup_ingress_cells),
      .o_remove              (flush_remove),
      .o_free_valid          (flush_free_valid),
      .o_free_entry          (flush_free_entry),
      .i_free_ready          (flush_free_ready),
      .o_state_valid         (flush_state_valid),
      .o_state_head          (flush_state_head),
      .o_state_direct        (flush_state_direct),
      .i_state_ready         (flush_ready && !release_hold),
      .i_release_room        (!release_hold),
      .o_return_valid        (flush_return_valid),
      .o_return              (flush_return),
      .i_return_ready        (flush_return_ready)
  );

  // Share the copy-store reads and the pool free port, the head fetch first
  assign fetch_next_valid = heads_next_valid || flush_next_valid;
  assign fetch_next_entry = heads_next_valid ? heads_next_entry : flush_next_entry;
  assign fetch_copy_valid = heads_copy_valid || flush_copy_valid;
  assign fetch_copy_entry = heads_copy_valid ? heads_copy_entry : flush_copy_entry;
  assign flush_free_ready = !heads_free_valid && pool_room;
  assign entry_free_valid = heads_free_valid || flush_free_valid;
  assign entry_free       = heads_free_valid ? heads_free_entry : flush_free_entry;

  // Hold length fixes during a flush walk, so that a removed copy is read and looked up alike
  assign store_fix_valid  = fix_valid && !flush_walking;

  // Pool of copy entries
  ism_queue_copy_pool u_pool (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_valid(alloc_valid),
      .o_alloc_entry(alloc_entry),
      .o_empty      (pool_empty),
      .i_alloc_take (place),
      .i_free_valid (entry_free_valid),
      .i_free_entry (entry_free),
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
      .i_fetch_next_valid(fetch_next_valid),
      .i_fetch_next_entry(fetch_next_entry),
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
      .i_fetch_copy_valid(fetch_copy_valid),
      .i_fetch_copy_entry(fetch_copy_entry),
      .o_fetch_copy      (fetched_copy),
      .i_fix_valid       (store_fix_valid),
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
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_copy_valid           (fire && enqueue_frame.cut_through),
      .i_copy_first           (enqueue_first),
      .i_copy_last            (enqueue_last),
      .i_copy_tracked         (place && enqueue_linked),
      .i_copy_owed            (enqueue_drop),
      .i_copy_port            (enqueue_port),
      .i_copy_entry           (alloc_entry),
      .i_copy_frame           (enqueue_frame),
      .o_port_busy_next       (port_busy_next),
      .i_writer_end_valid     (end_slot_valid_r && !release_hold && !end_cut_pending),
      .i_writer_end           (end_slot_r),
      .o_writer_end_ready     (end_accept),
      .o_notify               (notify),
      .o_notice               (notice),
      .o_state_valid          (end_state_valid),
      .o_state_head           (end_state_head),
      .i_state_ready          (end_state_ready),
      .o_desc_valid           (end_desc_valid),
      .o_desc_page            (end_desc_page),
      .o_desc                 (end_desc),
      .i_install_valid        (install_valid),
      .i_install_copy         (install_copy),
      .i_install_port         (install_port),
      .o_install_length       (install_length),
      .o_install_aborted      (install_aborted),
      .o_install_bound        (install_bound),
      .o_install_ingress_cells(install_ingress_cells),
      .o_install_charged_cells(install_charged_cells),
      .o_install_cut          (install_cut),
      .o_fix_valid            (fix_valid),
      .o_fix_entry            (fix_entry),
      .o_fix_copy             (fix_copy),
      .i_fix_grant            (fix_grant),
      .i_pin_valid            (flush_detach && (flush_count != '0)),
      .i_pin_copy             (flush_head_copy),
      .i_flush_valid          (flush_remove),
      .i_flush_copy           (flush_lookup_copy),
      .i_flush_port           (flush_lookup_port),
      .o_flush_bound          (flush_lookup_bound),
      .o_flush_cells          (flush_lookup_cells),
      .o_flush_ingress_cells  (flush_lookup_ingress_cells),
      .i_walker_cut_valid     (walker_cut_valid_r),
      .i_walker_cut_src       (walker_cut_src_r),
      .i_walker_cut_dest      (walker_cut_dest_r),
      .i_walker_cut_head      (walker_cut_head_r),
      .o_owed_valid           (owed_valid),
      .o_owed                 (owed),
      .i_owed_ready           (owed_ready),
      .i_owed_hold            (flush_state_first)
  );

  assign o_writer_end_notify = notify;
  assign o_writer_end_notice = notice;

  // Select the granted copy's cut flag and source by comparing every port
  always_comb begin
    grant_cut = 1'b0;
    grant_src = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (grant_port == PORT_W'(port)) begin
        grant_cut = o_walk[port].copy.cut;
        grant_src = o_walk[port].copy.src_port;
      end
    end
  end

  // Decode the granted port, so that no select can pass the end of a port map
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      grant_op_dest[port] = (grant_op_port_r == PORT_W'(port));
    end
  end

  // Find a refusal of the granted copy that its record takes only at the writer end. The writer
  // state holds it until the end slot takes the end, and the slot and then the notice hold it
  // until the heads and records have it, so the three together leave no gap. The check runs a
  // cycle after the grant, off the late grant select.
  always_comb begin
    grant_op_refused = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (grant_op_src_r == PORT_W'(port)) begin
        grant_op_refused = i_writer_state[port].active && (i_writer_state[port].head == grant_op_head_r) &&
            ((i_writer_state[port].cut & grant_op_dest) != '0);
      end
    end
    if (end_slot_valid_r && (end_slot_r.head == grant_op_head_r) && ((end_slot_r.cut & grant_op_dest) != '0)) begin
      grant_op_refused = 1'b1;
    end
    if (notify && (notice.head == grant_op_head_r) && ((notice.cut & grant_op_dest) != '0)) begin
      grant_op_refused = 1'b1;
    end
  end

  // Register a shared grant for the frame state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_op_valid_r <= 1'b0;
    end else begin
      grant_op_valid_r <= grant && grant_shared;
    end
  end

  always_ff @(posedge i_clk) begin
    grant_op_head_r <= grant_head;
    grant_op_port_r <= grant_port;
    grant_op_src_r  <= grant_src;
    grant_op_cut_r  <= grant_cut;
  end

  // Stamp operations with the cycle of their request, for the checks of the release count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + stamp_t'(1);
    end
  end

  // Hold a writer end in a slot, so that the write pipeline sees a ready from a register
  assign o_writer_end_ready = !end_slot_valid_r;
  assign end_taken = end_slot_valid_r && !release_hold && !end_cut_pending && end_accept;

  assign end_slot_valid_nxt = (i_writer_end_valid && o_writer_end_ready) ||
      (end_slot_valid_r && !end_taken);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_slot_valid_r <= 1'b0;
    end else begin
      end_slot_valid_r <= end_slot_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_writer_end_valid && o_writer_end_ready) begin
      end_slot_r <= i_writer_end;
    end
    if (end_taken) begin
      end_stamp_r <= cycle_r;
    end
  end

  // Register each walker's finish, so that no output of this unit follows a finish in its own
  // cycle. A walker ends one copy at a time, and the frame state takes a registered finish
  // within a bounded wait.
  assign o_finish_ready = ~finish_held_r & {NUM_PORTS{cut_room}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      finish_held_r    <= '0;
      finish_waiting_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_finish_valid[port] && o_finish_ready[port]) begin
          finish_held_r[port] <= 1'b1;
        end else if (finish_take[port]) begin
          finish_held_r[port] <= 1'b0;
        end
        finish_waiting_r[port] <= i_finish_valid[port] && !o_finish_ready[port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_finish_valid[port] && o_finish_ready[port]) begin
        finish_head_r[port]  <= i_finish_head[port];
        finish_cut_r[port]   <= i_finish_cut[port];
        finish_src_r[port]   <= i_finish_src[port];
        finish_lone_r[port]  <= i_finish_lone[port];
        finish_stamp_r[port] <= finish_waiting_r[port] ? finish_raised_r[port] : cycle_r;
      end
      finish_raised_r[port] <= finish_waiting_r[port] ? finish_raised_r[port] : cycle_r;
    end
  end

  // A registered finish that cuts its copy reaches the writer's record before the writer end.
  // Hold the writer end of a source while such a finish waits, arrives in this cycle, or has its
  // cut on the way to the records.
  always_comb begin
    end_cut_pending = walker_cut_valid_r && (walker_cut_src_r == end_slot_r.src_port);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if ((finish_held_r[port] && finish_cut_r[port] && (finish_src_r[port] == end_slot_r.src_port)) ||
          (i_finish_valid[port] && o_finish_ready[port] && i_finish_cut[port] &&
           (i_finish_src[port] == end_slot_r.src_port))) begin
        end_cut_pending = 1'b1;
      end
    end
  end

  // Stamp a flush removal from the first cycle it is offered
  assign flush_request = flush_state_valid && !release_hold;
  assign flush_stamp   = flush_waiting_r ? flush_raised_r : cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_waiting_r <= 1'b0;
    end else begin
      flush_waiting_r <= flush_request && !flush_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    flush_raised_r <= flush_stamp;
  end

  // Take an enqueue that needs the frame state when its ports have room and the sources that can
  // add releases are not held. A dropped copy waits in a slot for the readers' port, so that it
  // is selected after its frame's init.
  assign init_needed = enqueue_first && enqueue_shared;
  assign state_enqueue_ready = (!init_needed || init_ready) && (!enqueue_drop || !drop_slot_valid_r) &&
      !release_hold && !flush_enqueue_hold && cut_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_slot_valid_r <= 1'b0;
    end else if (fire && enqueue_drop) begin
      drop_slot_valid_r <= 1'b1;
    end else if (drop_slot_ready) begin
      drop_slot_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fire && enqueue_drop) begin
      drop_slot_head_r   <= enqueue_frame.head;
      drop_slot_direct_r <= !enqueue_shared;
      drop_slot_cells_r  <= cells_of(enqueue_frame.length);
      drop_slot_stamp_r  <= cycle_r;
    end
  end

  // Hold grants of shared copies while the release unit is at its mark
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      shared_hold[queue] = release_hold && head_copy[queue].shared;
    end
  end

  // Frame state
  ism_queue_frame_state u_frame_state (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_grant_valid      (grant_op_valid_r),
      .i_grant_head       (grant_op_head_r),
      .i_grant_port       (grant_op_port_r),
      .i_grant_cut        (grant_op_cut_r || grant_op_refused),
      .o_lone_valid       (o_walk_lone_valid),
      .o_lone             (o_walk_lone),
      .i_init_valid       (fire && init_needed),
      .i_init_head        (enqueue_frame.head),
      .i_init_copies      (enqueue_refcount),
      .i_init_writing     (enqueue_frame.cut_through),
      .i_init_cells       (cells_of(enqueue_frame.length)),
      .o_init_ready       (init_ready),
      .i_writer_valid     (end_state_valid),
      .i_writer_head      (end_state_head),
      .i_writer_cells     (cells_of(notice.length)),
      .i_writer_stamp     (end_stamp_r),
      .o_writer_ready     (end_state_ready),
      .i_finish_valid     (finish_valid),
      .i_finish_head      (finish_head_r),
      .i_finish_lone      (finish_lone_r),
      .i_finish_cut       (finish_cut_r),
      .i_finish_stamp     (finish_stamp_r),
      .o_finish_ready     (finish_take),
      .i_flush_valid      (flush_request),
      .i_flush_first      (flush_state_first),
      .i_flush_head       (flush_state_head),
      .i_flush_direct     (flush_state_direct),
      .i_flush_cells      (cells_of(flush_lookup_copy.length)),
      .i_flush_stamp      (flush_stamp),
      .o_flush_ready      (flush_ready),
      .i_drop_valid       (drop_slot_valid_r),
      .i_drop_head        (drop_slot_head_r),
      .i_drop_direct      (drop_slot_direct_r),
      .i_drop_cells       (drop_slot_cells_r),
      .i_drop_stamp       (drop_slot_stamp_r),
      .o_drop_ready       (drop_slot_ready),
      .o_release_valid    (request_valid),
      .o_release_head     (request_head),
      .o_release_head_only(request_head_only),
      .o_release_cells    (request_cells),
      .o_release_stamp    (request_stamp)
  );

  // Report a copy dropped for lack of an entry. A store-and-forward copy returns
  // its charges now, a cut-through copy once its writer has ended.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_valid_r        <= 1'b0;
      drop_return_valid_r <= 1'b0;
    end else begin
      drop_valid_r        <= fire && enqueue_drop;
      drop_return_valid_r <= fire && enqueue_drop && !enqueue_frame.cut_through;
    end
  end

  always_ff @(posedge i_clk) begin
    drop_queue_r <= queue_of(enqueue_port, enqueue_frame.class_id);
    drop_return_r <= '{
        queue_id: queue_of(enqueue_port, enqueue_frame.class_id),
        src_port: enqueue_frame.src_port,
        cells: cells_of(enqueue_frame.length),
        ingress_cells: enqueue_copy.ingress_cells
    };
  end

  assign o_copy_pool_drop_valid = drop_valid_r;
  assign o_copy_pool_drop_queue = drop_queue_r;

  // Return charges one a cycle: drops first, then owed charges, then flush removals
  assign owed_ready = !drop_return_valid_r;
  assign flush_return_ready = !drop_return_valid_r && !owed_valid;
  assign charge_return_valid_nxt = drop_return_valid_r || owed_valid || flush_return_valid;

  always_comb begin
    if (drop_return_valid_r) begin
      charge_return_nxt = drop_return_r;
    end else if (owed_valid) begin
      charge_return_nxt = owed;
    end else begin
      charge_return_nxt = flush_return;
    end
  end

  // Register the chosen return, because the flush's record lookup leaves no time for the logic
  // outside the port. Admission takes a return in every cycle, so the register never holds one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_return_valid_r <= 1'b0;
    end else begin
      charge_return_valid_r <= charge_return_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    charge_return_r <= charge_return_nxt;
  end

  assign o_charge_return_valid = charge_return_valid_r;
  assign o_charge_return       = charge_return_r;

  // Hold back registered finishes that end a copy under its writer while the cut queue is
  // short of room, which keeps one slot free for a flush removal in every cycle
  assign cut_room              = (cut_count_r <= CUT_COUNT_W'(CUT_DEPTH - 3));
  assign finish_valid          = finish_held_r & ~(finish_cut_r &{NUM_PORTS{!cut_room}});

  // Pick the cut of the finish taken this cycle, at most one
  always_comb begin
    walker_cut_valid = 1'b0;
    walker_cut       = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (finish_take[port] && finish_cut_r[port]) begin
        walker_cut_valid = 1'b1;
        walker_cut = '{
            src: finish_src_r[port],
            dest: PORT_W'(port),
            head: finish_head_r[port],
            lone: finish_lone_r[port]
        };
      end
    end
  end

  // Hand the walker's cut to the records from a register, off the frame state's arbitration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walker_cut_valid_r <= 1'b0;
    end else begin
      walker_cut_valid_r <= walker_cut_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    walker_cut_src_r  <= walker_cut.src;
    walker_cut_dest_r <= walker_cut.dest;
    walker_cut_head_r <= walker_cut.head;
  end

  // Queue every cut: a removed bound copy, a dropped cut-through copy and a walker's
  assign flush_cut_push = flush_remove && flush_lookup_bound;
  assign drop_cut_push = fire && enqueue_drop && enqueue_frame.cut_through;
  assign flush_cut = '{
          src: flush_lookup_copy.src_port,
          dest: flush_lookup_port,
          head: flush_lookup_copy.head,
          lone: 1'b0
      };
  assign drop_cut = '{
          src: enqueue_frame.src_port,
          dest: enqueue_port,
          head: enqueue_frame.head,
          lone: 1'b0
      };
  assign cut_pop = (cut_count_r != '0);

  assign cut_slot_flush = cut_write_r;
  assign cut_slot_drop = cut_write_r + CUT_PTR_W'(flush_cut_push);
  assign cut_slot_walker = cut_slot_drop + CUT_PTR_W'(drop_cut_push);
  assign cut_count_nxt   = cut_count_r + CUT_COUNT_W'(flush_cut_push) + CUT_COUNT_W'(drop_cut_push)
      + CUT_COUNT_W'(walker_cut_valid) - CUT_COUNT_W'(cut_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_read_r  <= '0;
      cut_write_r <= '0;
      cut_count_r <= '0;
    end else begin
      cut_read_r  <= cut_read_r + CUT_PTR_W'(cut_pop);
      cut_write_r <= cut_slot_walker + CUT_PTR_W'(walker_cut_valid);
      cut_count_r <= cut_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (flush_cut_push) begin
      cut_fifo_r[cut_slot_flush] <= flush_cut;
    end
    if (drop_cut_push) begin
      cut_fifo_r[cut_slot_drop] <= drop_cut;
    end
    if (walker_cut_valid) begin
      cut_fifo_r[cut_slot_walker] <= walker_cut;
    end
  end

  assign o_flush_cut_valid = cut_pop;
  assign o_flush_cut_src   = cut_fifo_r[cut_read_r].src;
  assign o_flush_cut_dest  = cut_fifo_r[cut_read_r].dest;
  assign o_flush_cut_head  = cut_fifo_r[cut_read_r].head;
  assign o_flush_cut_lone  = cut_fifo_r[cut_read_r].lone;

  assign o_flushed_valid   = flush_remove;
  assign o_flushed_queue   = flush_queue;

  // Release count and releases
  ism_queue_release u_release (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cycle(cycle_r),
      .i_request_valid(request_valid),
      .i_request_head(request_head),
      .i_request_head_only(request_head_only),
      .i_request_cells(request_cells),
      .i_request_stamp(request_stamp),
      .o_hold(release_hold),
      .o_count_valid(o_release_count_valid),
      .o_count_pages(o_release_count_pages),
      .o_release_valid(o_release_valid),
      .o_release(o_release),
      .i_release_ready(i_release_ready)
  );

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_one_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(
      {drop_return_valid_r, owed_valid && owed_ready, flush_return_valid}
  ))
  else $error("%m: two charge returns in one cycle");

  a_cut_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) cut_count_r <= CUT_COUNT_W'(CUT_DEPTH))
  else $error("%m: cut queue overflow");

  a_cut_room_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    drop_cut_push || walker_cut_valid |-> cut_room)
  else $error("%m: copy-pool drop or walker cut queued without room");

  a_one_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !(heads_free_valid && flush_free_valid))
  else $error("%m: head fetch and flush freed an entry in one cycle");

  a_grant_not_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) (grant_queues & enqueue_blocked) == '0)
  else $error("%m: grant of a lone head while a copy is linked behind it");

  // Each frame handed to the frame state is released once
  logic [NUM_PAGES-1:0] live_r;
  logic                 tracked;

  assign tracked = fire && enqueue_first && (enqueue_shared || enqueue_drop);

  // The simulation-only map of live frames is wider than the replication limit
  /* verilator lint_off WIDTHCONCAT */
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      if (tracked) begin
        live_r[enqueue_frame.head] <= 1'b1;
      end
      if (flush_state_valid && flush_ready && !release_hold && flush_state_direct) begin
        live_r[flush_state_head] <= 1'b1;
      end
      if (o_release_valid && i_release_ready) begin
        live_r[o_release.head] <= 1'b0;
      end
    end
  end
  /* verilator lint_on WIDTHCONCAT */

  a_live_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) tracked |-> !live_r[enqueue_frame.head])
  else $error("%m: frame %0d tracked again before its release", enqueue_frame.head);

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_release_valid && i_release_ready |-> live_r[o_release.head])
  else $error("%m: frame %0d released without a live state", o_release.head);

  // Every writer end that the slot takes reaches the cut-through records once
  int unsigned ends_in_r;
  int unsigned ends_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ends_in_r  <= 0;
      ends_out_r <= 0;
    end else begin
      ends_in_r  <= ends_in_r + int'(i_writer_end_valid && o_writer_end_ready);
      ends_out_r <= ends_out_r + int'(end_taken);
    end
  end

  a_writer_end_slot_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    end_slot_valid_r && !end_taken |=> end_slot_valid_r && $stable(
      end_slot_r
  ))
  else $error("%m: writer end in the slot overwritten");

  a_writer_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    ends_in_r - ends_out_r == int'(end_slot_valid_r))
  else $error("%m: writer end lost or doubled, %0d in and %0d out", ends_in_r, ends_out_r);

  a_one_cut_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(
      finish_take & finish_cut_r
  ))
  else $error("%m: more than one walker's cut taken in a cycle");

  a_finish_taken_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) (finish_take & ~finish_held_r) == '0)
  else $error("%m: finish taken without a registered request");

  // Copy pool run dry, which settings that a commit accepts never cause at the top
  c_copy_pool_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) drop_valid_r);
`endif

endmodule
