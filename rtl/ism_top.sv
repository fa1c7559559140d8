// Insch-MMU top level

module ism_top
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pclk,
    input logic i_presetn,

    // Ingress streams
    input  logic [NUM_PORTS-1:0]                i_rx_tvalid,
    output logic [NUM_PORTS-1:0]                o_rx_tready,
    input  logic [NUM_PORTS-1:0][   BEAT_W-1:0] i_rx_tdata,
    input  logic [NUM_PORTS-1:0][   KEEP_W-1:0] i_rx_tkeep,
    input  logic [NUM_PORTS-1:0]                i_rx_tlast,
    input  logic [NUM_PORTS-1:0][RX_USER_W-1:0] i_rx_tuser,

    // Egress streams
    output logic [NUM_PORTS-1:0]                o_tx_tvalid,
    input  logic [NUM_PORTS-1:0]                i_tx_tready,
    output logic [NUM_PORTS-1:0][   BEAT_W-1:0] o_tx_tdata,
    output logic [NUM_PORTS-1:0][   KEEP_W-1:0] o_tx_tkeep,
    output logic [NUM_PORTS-1:0]                o_tx_tlast,
    output logic [NUM_PORTS-1:0][TX_USER_W-1:0] o_tx_tuser,

    // Scheduler
    input  logic [ NUM_PORTS-1:0]              i_deq_valid,
    input  logic [ NUM_PORTS-1:0][CLASS_W-1:0] i_deq_class,
    output logic [ NUM_PORTS-1:0]              o_deq_ready,
    output logic [NUM_QUEUES-1:0]              o_q_nonempty,
    output logic [NUM_QUEUES-1:0][  LEN_W-1:0] o_q_head_length,
    output logic [NUM_QUEUES-1:0]              o_q_head_bound,

    // Registers
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    output logic o_irq
);

  // Reset synchronizers, the core one with the post-reset initialization
  logic core_rst_n;
  logic core_open;
  logic apb_rst_n;

  ism_reset_sync #(
      .STAGES     (2),
      .INIT_CYCLES(INIT_CYCLES)
  ) u_core_reset_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(core_rst_n),
      .o_open (core_open)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // The APB domain has no initialization, and takes the assertion on its clock, so that no
  // request launch meets it
  ism_reset_sync #(
      .STAGES     (2),
      .STEP_ASSERT(1'b1)
  ) u_apb_reset_sync (
      .i_clk  (i_pclk),
      .i_rst_n(i_presetn),
      .o_rst_n(apb_rst_n),
      .o_open ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Active settings from the register file
  settings_t                        settings;
  power_settings_t                  power_settings;
  admit_settings_t                  admit_settings;
  setting_t                         shared_limit;
  setting_t        [NUM_QUEUES-1:0] candidate_reservation;
  setting_t                         scrub_interval;
  logic            [          31:0] link_inject;
  logic            [          31:0] sweep_timeout;
  logic                             sweep_start;

  // Queue flush and copy-pool drops
  logic                             flush_start;
  queue_t                           flush_queue;
  logic            [          31:0] flush_status;
  logic                             flush_done;
  logic                             flushed_valid;
  queue_t                           flushed_queue;
  logic                             copy_pool_drop_valid;
  queue_t                           copy_pool_drop_queue;
  logic                             queue_return_valid;
  charge_t                          queue_return;
  logic                             flush_cut_valid;
  port_t                            flush_cut_src;
  port_t                            flush_cut_dest;
  page_t                            flush_cut_head;
  logic                             flush_cut_lone;
  logic                             admit_flush_cut_lone;
  logic                             admit_flush_cut_valid;
  port_t                            admit_flush_cut_src;
  port_t                            admit_flush_cut_dest;
  frame_tag_t                       admit_flush_cut_tag;
  port_map_t                        decision_flush_cut;
  port_map_t                        decision_held;
  logic                             admit_cut_valid;
  port_t                            admit_cut_src;
  port_t                            admit_cut_dest;
  cell_count_t                      admit_cut_uncharged;

  // Admission nets
  setting_t                         candidate_use;
  logic                             candidate_valid;
  setting_t                         shared_use;
  setting_t                         uncharged_pages;
  setting_t                         reserved_use;
  setting_t        [NUM_QUEUES-1:0] queue_depth;
  setting_t        [ NUM_PORTS-1:0] ingress_shared;

  // Admission request and decision
  logic                             admit_valid;
  port_t                            admit_port;
  logic                             admit_first;
  logic                             admit_last;
  logic                             admit_discard;
  logic                             admit_cut_through;
  port_map_t                        admit_port_map;
  class_t                           admit_class;
  color_e                           admit_color;
  logic                             decision_valid;
  port_map_t                        decision_copies;
  port_map_t                        decision_refused;
  drop_reason_e    [ NUM_PORTS-1:0] decision_reason;
  cell_count_t     [ NUM_PORTS-1:0] decision_ingress_cells;

  // Charge returns of the walkers
  logic            [ NUM_PORTS-1:0] return_valid;
  charge_t         [ NUM_PORTS-1:0] return_charge;

  // Pages that no copy pays for, counted in shared use until they are freed
  logic                             release_count_valid;
  release_pages_t                   release_count_pages;
  logic            [ NUM_PORTS-1:0] held_valid;
  cell_count_t     [ NUM_PORTS-1:0] held_pages;
  logic            [ NUM_PORTS-1:0] held_free;
  cell_count_t                      reclaim_left_pages;
  logic            [ NUM_PORTS-1:0] walker_left_valid;
  cell_count_t     [ NUM_PORTS-1:0] walker_left_pages;

  // Power state
  localparam int STATE_W = 2;

  logic          [          NUM_BANKS-1:0]                    bank_awake;
  logic          [          NUM_BANKS-1:0]                    bank_waking;
  logic          [          NUM_BANKS-1:0]                    bank_draining;
  logic          [          NUM_BANKS-1:0]                    bank_drain_start;
  logic          [          NUM_BANKS-1:0]                    bank_shutdown;
  logic          [          NUM_BANKS-1:0]                    bank_restart;
  logic          [          NUM_BANKS-1:0]                    bank_powered_up;
  logic          [          NUM_BANKS-1:0][      STATE_W-1:0] bank_state;
  logic          [          NUM_BANKS-1:0]                    bank_write_wait;
  logic          [          NUM_BANKS-1:0]                    data_busy;
  logic          [          NUM_BANKS-1:0]                    link_busy;
  logic          [          NUM_BANKS-1:0]                    list_busy;
  logic                                                       current_epoch;

  // Status nets
  logic          [          NUM_PORTS-1:0][              2:0] ingress_error;
  logic                                                       alloc_stall;
  logic                                                       alloc_wake;
  logic          [          NUM_BANKS-1:0][ BANK_COUNT_W-1:0] bank_free_count;
  logic          [       PAGE_COUNT_W-1:0]                    free_count;
  logic                                                       enqueue_backlog;
  logic                                                       reclaim_busy;
  logic                                                       reclaim_pending;
  logic                                                       reclaim_uncorrectable;
  logic                                                       link_error_valid;
  link_capture_t                                              link_error_capture;
  logic                                                       link_inject_done;
  logic                                                       scrub_pass;
  logic                                                       scrub_uncorrectable;
  logic          [          NUM_BANKS-1:0]                    link_light_sleep;
  logic          [          NUM_BANKS-1:0]                    bank_light_sleep;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bank accesses and link access kinds are observation points only
  link_kind_e    [          NUM_BANKS-1:0]                    link_access_kind;
  logic          [          NUM_BANKS-1:0]                    link_access_valid;
  logic          [          NUM_BANKS-1:0]                    bank_access;
  /* verilator lint_on UNUSEDSIGNAL */

  // Ingress to write pipeline
  logic          [          NUM_PORTS-1:0]                    cell_valid;
  logic          [          NUM_PORTS-1:0]                    cell_ready;
  cell_data_t    [          NUM_PORTS-1:0]                    cell_data;
  cell_info_t    [          NUM_PORTS-1:0]                    cell_info;
  length_t       [          NUM_PORTS-1:0]                    cell_limit;
  logic          [          NUM_PORTS-1:0]                    rx_tready;
  logic          [          NUM_PORTS-1:0]                    tx_tvalid;
  logic          [         NUM_QUEUES-1:0]                    q_nonempty;
  logic          [          NUM_PORTS-1:0]                    deq_ready;

  // Allocation
  logic          [          NUM_BANKS-1:0]                    alloc_available;
  logic                                                       alloc_exhausted;
  logic          [          NUM_BANKS-1:0][CACHE_LEVEL_W-1:0] alloc_level;
  index_t        [          NUM_BANKS-1:0]                    alloc_index;
  logic                                                       alloc_valid;
  bank_t                                                      alloc_bank;
  logic                                                       alloc_epoch;
  logic          [                    1:0]                    epoch_writer;

  // Frees
  logic          [NUM_FREE_REQUESTERS-1:0]                    free_valid;
  page_t         [NUM_FREE_REQUESTERS-1:0]                    free_page;
  logic          [NUM_FREE_REQUESTERS-1:0]                    free_head;
  logic          [NUM_FREE_REQUESTERS-1:0]                    free_ready;

  // Page audit
  logic                                                       check_valid;
  page_t                                                      check_page;
  logic                                                       check_head;
  logic                                                       verdict_valid;
  page_t                                                      verdict_page;
  logic                                                       verdict_refused;
  logic                                                       verdict_push;
  logic          [          NUM_BANKS-1:0]                    entry_valid;
  index_t        [          NUM_BANKS-1:0]                    entry_index;
  logic          [          NUM_BANKS-1:0]                    entry_ready;
  logic          [          NUM_BANKS-1:0]                    entry_done;
  logic          [          NUM_BANKS-1:0]                    entry_refused;
  index_t        [          NUM_BANKS-1:0]                    entry_done_index;
  logic          [          NUM_BANKS-1:0]                    rebuild_start;
  logic          [          NUM_BANKS-1:0]                    bank_rebuilding;
  logic          [          NUM_BANKS-1:0]                    audit_rebuilding;
  logic          [          NUM_BANKS-1:0]                    rebuild_done;
  logic                                                       rebuild_push_valid;
  page_t                                                      rebuild_push_page;
  logic                                                       rebuild_push_ready;
  logic                                                       free_drain;
  logic                                                       free_busy;
  logic          [          NUM_BANKS-1:0][ BANK_COUNT_W-1:0] bank_bump;
  logic          [       PAGE_COUNT_W-1:0]                    checked_free_count;
  logic                                                       sweep_busy;
  logic                                                       sweep_done;
  logic                                                       sweep_blocked;
  logic          [                   15:0]                    sweep_freed;
  logic                                                       audit_mismatch;
  logic          [       PAGE_COUNT_W-1:0]                    audit_allocated;
  logic                                                       fault_free;
  logic                                                       fault_valid;
  logic                                                       fault_is_free;
  page_t                                                      fault_page;
  logic          [              IRQ_W-1:0]                    audit_irq_event;

  // Free-list link port
  logic          [          NUM_BANKS-1:0]                    list_valid;
  logic          [          NUM_BANKS-1:0]                    list_write;
  logic          [          NUM_BANKS-1:0]                    list_null;
  index_t        [          NUM_BANKS-1:0]                    list_index;
  page_t         [          NUM_BANKS-1:0]                    list_wdata;
  logic          [          NUM_BANKS-1:0]                    list_ready;
  logic          [          NUM_BANKS-1:0]                    list_rvalid;
  page_t         [          NUM_BANKS-1:0]                    list_rdata;
  logic          [          NUM_BANKS-1:0]                    list_uncorrectable;

  // Data writes
  logic          [          NUM_BANKS-1:0]                    bank_write_ready;
  logic          [          NUM_BANKS-1:0]                    bank_write_asleep;
  logic                                                       bank_write_valid;
  page_t                                                      bank_write_page;
  cell_data_t                                                 bank_write_data;

  // Chain link writes
  logic                                                       chain_valid;
  page_t                                                      chain_page;
  page_t                                                      chain_next;
  port_t                                                      chain_tag;
  logic          [          NUM_BANKS-1:0]                    chain_ready;
  logic                                                       chain_done;
  port_t                                                      chain_done_tag;

  // Enqueue and writer state
  logic                                                       enqueue_valid;
  frame_t                                                     enqueue_frame;
  logic                                                       enqueue_ready;
  writer_state_t [          NUM_PORTS-1:0]                    writer_state;
  length_t       [          NUM_PORTS-1:0]                    writer_limit;
  logic                                                       writer_end_valid;
  writer_end_t                                                writer_end;
  logic                                                       writer_end_ready;
  logic                                                       writer_end_notify;
  writer_end_t                                                writer_end_notice;

  // Discarded chains and released frames
  logic                                                       discard_valid;
  release_t                                                   discard;
  logic                                                       discard_ready;
  logic                                                       release_valid;
  release_t                                                   release_frame;
  logic                                                       release_ready;

  // Walkers
  logic          [          NUM_PORTS-1:0]                    walker_idle;
  logic          [          NUM_PORTS-1:0]                    walk_valid;
  walk_t         [          NUM_PORTS-1:0]                    walk;
  logic          [          NUM_PORTS-1:0]                    walk_lone_valid;
  logic          [          NUM_PORTS-1:0]                    walk_lone;
  logic          [          NUM_PORTS-1:0]                    finish_valid;
  page_t         [          NUM_PORTS-1:0]                    finish_head;
  logic          [          NUM_PORTS-1:0]                    finish_aborted;
  logic          [          NUM_PORTS-1:0]                    finish_cut;
  port_t         [          NUM_PORTS-1:0]                    finish_src;
  logic          [          NUM_PORTS-1:0]                    finish_lone;
  logic          [          NUM_PORTS-1:0]                    finish_ready;

  // Data reads
  logic          [          NUM_PORTS-1:0]                    read_valid;
  page_t         [          NUM_PORTS-1:0]                    read_page;
  read_prio_e    [          NUM_PORTS-1:0]                    read_prio;
  logic          [          NUM_PORTS-1:0]                    read_ready;
  logic          [          NUM_PORTS-1:0]                    read_rvalid;
  cell_data_t    [          NUM_PORTS-1:0]                    read_data;

  // Walker link reads
  logic          [          NUM_PORTS-1:0]                    walk_link_valid;
  page_t         [          NUM_PORTS-1:0]                    walk_link_page;
  logic          [          NUM_PORTS-1:0]                    walk_link_scheduled;
  logic          [          NUM_PORTS-1:0]                    walk_link_ready;
  logic          [          NUM_PORTS-1:0]                    walk_link_rvalid;
  page_t         [          NUM_PORTS-1:0]                    walk_link_next;
  logic          [          NUM_PORTS-1:0]                    walk_link_uncorrectable;

  // Reclaim link reads
  logic                                                       reclaim_link_valid;
  page_t                                                      reclaim_link_page;
  logic                                                       reclaim_link_ready;
  logic                                                       reclaim_link_rvalid;
  page_t                                                      reclaim_link_next;
  logic                                                       reclaim_link_uncorrectable;

  // Link status

  // Ingress ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ingress
    ism_ingress u_ingress (
        .i_clk       (i_clk),
        .i_rst_n     (core_rst_n),
        .i_open      (core_open),
        .i_max_length(settings.port_max_length[port]),
        .i_rx_tvalid (i_rx_tvalid[port]),
        .o_rx_tready (rx_tready[port]),
        .i_rx_tdata  (i_rx_tdata[port]),
        .i_rx_tkeep  (i_rx_tkeep[port]),
        .i_rx_tlast  (i_rx_tlast[port]),
        .i_rx_tuser  (rx_user_t'(i_rx_tuser[port])),
        .o_cell_valid(cell_valid[port]),
        .i_cell_ready(cell_ready[port]),
        .o_cell_data (cell_data[port]),
        .o_cell_info (cell_info[port]),
        .o_cell_limit(cell_limit[port]),
        .o_error     (ingress_error[port])
    );
  end

  assign o_rx_tready = rx_tready & {NUM_PORTS{core_open && i_rst_n}};

  // Write pipeline
  ism_write_pipe u_write_pipe (
      .i_clk                   (i_clk),
      .i_rst_n                 (core_rst_n),
      .i_settings              (settings),
      .i_epoch                 (current_epoch),
      .i_cell_valid            (cell_valid),
      .o_cell_ready            (cell_ready),
      .i_cell_data             (cell_data),
      .i_cell_info             (cell_info),
      .i_cell_limit            (cell_limit),
      .o_admit_valid           (admit_valid),
      .o_admit_port            (admit_port),
      .o_admit_first           (admit_first),
      .o_admit_last            (admit_last),
      .o_admit_discard         (admit_discard),
      .o_admit_cut_through     (admit_cut_through),
      .o_admit_port_map        (admit_port_map),
      .o_admit_class           (admit_class),
      .o_admit_color           (admit_color),
      .i_decision_valid        (decision_valid),
      .i_decision_copies       (decision_copies),
      .i_decision_refused      (decision_refused),
      .i_decision_ingress_cells(decision_ingress_cells),
      .i_decision_flush_cut    (decision_flush_cut),
      .i_decision_held         (decision_held),
      .i_flush_cut_valid       (flush_cut_valid),
      .i_flush_cut_src         (flush_cut_src),
      .i_flush_cut_dest        (flush_cut_dest),
      .i_flush_cut_head        (flush_cut_head),
      .i_flush_cut_lone        (flush_cut_lone),
      .o_admit_flush_cut_valid (admit_flush_cut_valid),
      .o_admit_flush_cut_src   (admit_flush_cut_src),
      .o_admit_flush_cut_dest  (admit_flush_cut_dest),
      .o_admit_flush_cut_tag   (admit_flush_cut_tag),
      .o_admit_flush_cut_lone  (admit_flush_cut_lone),
      .i_admit_cut_valid       (admit_cut_valid),
      .i_admit_cut_src         (admit_cut_src),
      .i_admit_cut_dest        (admit_cut_dest),
      .i_admit_cut_uncharged   (admit_cut_uncharged),
      .i_alloc_available       (alloc_available),
      .i_alloc_level           (alloc_level),
      .i_alloc_index           (alloc_index),
      .o_alloc_valid           (alloc_valid),
      .o_alloc_bank            (alloc_bank),
      .o_alloc_epoch           (alloc_epoch),
      .o_alloc_stall           (alloc_stall),
      .o_alloc_wake            (alloc_wake),
      .i_bank_write_ready      (bank_write_ready),
      .i_bank_write_asleep     (bank_write_asleep),
      .o_bank_write_valid      (bank_write_valid),
      .o_bank_write_page       (bank_write_page),
      .o_bank_write_data       (bank_write_data),
      .o_chain_valid           (chain_valid),
      .o_chain_page            (chain_page),
      .o_chain_next            (chain_next),
      .o_chain_tag             (chain_tag),
      .i_chain_ready           (chain_ready),
      .i_chain_done            (chain_done),
      .i_chain_done_tag        (chain_done_tag),
      .o_enqueue_valid         (enqueue_valid),
      .o_enqueue_frame         (enqueue_frame),
      .i_enqueue_ready         (enqueue_ready),
      .o_writer_state          (writer_state),
      .o_writer_limit          (writer_limit),
      .o_epoch_writer          (epoch_writer),
      .o_writer_end_valid      (writer_end_valid),
      .o_writer_end            (writer_end),
      .i_writer_end_ready      (writer_end_ready),
      .o_discard_valid         (discard_valid),
      .o_discard               (discard),
      .i_discard_ready         (discard_ready)
  );

  // Allocator
  ism_alloc u_alloc (
      .i_clk               (i_clk),
      .i_rst_n             (core_rst_n),
      .i_bank_awake        (bank_powered_up),
      .i_bank_draining     (bank_draining),
      .i_bank_drain_start  (bank_drain_start),
      .i_bank_restart      (bank_restart),
      .o_alloc_available   (alloc_available),
      .o_alloc_exhausted   (alloc_exhausted),
      .o_alloc_level       (alloc_level),
      .o_alloc_index       (alloc_index),
      .i_alloc_valid       (alloc_valid),
      .i_alloc_bank        (alloc_bank),
      .i_free_valid        (free_valid),
      .i_free_page         (free_page),
      .i_free_head         (free_head),
      .o_free_ready        (free_ready),
      .o_check_valid       (check_valid),
      .o_check_page        (check_page),
      .o_check_head        (check_head),
      .i_verdict_valid     (verdict_valid),
      .i_verdict_page      (verdict_page),
      .i_verdict_refused   (verdict_refused),
      .i_verdict_push      (verdict_push),
      .o_entry_valid       (entry_valid),
      .o_entry_index       (entry_index),
      .i_entry_ready       (entry_ready),
      .i_entry_done        (entry_done),
      .i_entry_refused     (entry_refused),
      .i_entry_index       (entry_done_index),
      .o_rebuild_start     (rebuild_start),
      .o_rebuilding        (bank_rebuilding),
      .i_rebuild_done      (rebuild_done),
      .i_rebuild_push_valid(rebuild_push_valid),
      .i_rebuild_push_page (rebuild_push_page),
      .o_rebuild_push_ready(rebuild_push_ready),
      .i_free_drain        (free_drain),
      .o_free_busy         (free_busy),
      .o_list_valid        (list_valid),
      .o_list_write        (list_write),
      .o_list_null         (list_null),
      .o_list_index        (list_index),
      .o_list_wdata        (list_wdata),
      .i_list_ready        (list_ready),
      .i_list_rvalid       (list_rvalid),
      .i_list_rdata        (list_rdata),
      .i_list_uncorrectable(list_uncorrectable),
      .o_bank_free_count   (bank_free_count),
      .o_bank_bump         (bank_bump),
      .o_free_count        (free_count),
      .o_checked_free_count(checked_free_count),
      .o_bank_busy         (list_busy)
  );

  // Double allocations of one cycle, counted by the register file
  ism_csr_pkg::event_count_t fault_allocs;

  // Page audit: page state, page-count audit, leak sweep and free-list rebuild
  // The audit counts an allocation without a chain write in its cycle as the start of a frame.
  ism_audit u_audit (
      .i_clk             (i_clk),
      .i_rst_n           (core_rst_n),
      .i_bank_awake      (bank_powered_up),
      .i_bump            (bank_bump),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_page      (bank_write_page),
      .i_alloc_epoch     (alloc_epoch),
      .i_alloc_chained   (chain_valid),
      .i_free_valid      (check_valid),
      .i_free_page       (check_page),
      .i_free_head       (check_head),
      .o_free_done       (verdict_valid),
      .o_free_page       (verdict_page),
      .o_free_refused    (verdict_refused),
      .o_free_push       (verdict_push),
      .i_entry_valid     (entry_valid),
      .i_entry_index     (entry_index),
      .o_entry_ready     (entry_ready),
      .o_entry_done      (entry_done),
      .o_entry_refused   (entry_refused),
      .o_entry_index     (entry_done_index),
      .i_free_count      (checked_free_count),
      .i_free_busy       (free_busy),
      .o_free_drain      (free_drain),
      .i_sweep_start     (sweep_start),
      .i_sweep_timeout   (sweep_timeout),
      .i_epoch_writer    (epoch_writer),
      .o_sweep_free_valid(free_valid[FREE_SOURCE_SWEEP]),
      .o_sweep_free_page (free_page[FREE_SOURCE_SWEEP]),
      .i_sweep_free_ready(free_ready[FREE_SOURCE_SWEEP]),
      .o_sweep_busy      (sweep_busy),
      .o_sweep_done      (sweep_done),
      .o_sweep_blocked   (sweep_blocked),
      .o_sweep_freed     (sweep_freed),
      .o_epoch           (current_epoch),
      .i_rebuild_start   (rebuild_start),
      .o_rebuilding      (audit_rebuilding),
      .o_rebuild_done    (rebuild_done),
      .o_push_valid      (rebuild_push_valid),
      .o_push_page       (rebuild_push_page),
      .i_push_ready      (rebuild_push_ready),
      .o_audit_mismatch  (audit_mismatch),
      .o_audit_allocated (audit_allocated),
      .o_fault_allocs    (fault_allocs),
      .o_fault_free      (fault_free),
      .o_fault_valid     (fault_valid),
      .o_fault_is_free   (fault_is_free),
      .o_fault_page      (fault_page),
      .o_irq_event       (audit_irq_event)
  );

  assign free_head[FREE_SOURCE_SWEEP] = 1'b0;

  // Bank power manager
  ism_power u_power (
      .i_clk             (i_clk),
      .i_rst_n           (core_rst_n),
      .i_settings        (power_settings),
      .i_bank_free_count (bank_free_count),
      .i_data_busy       (data_busy),
      .i_link_busy       (link_busy),
      .i_list_busy       (list_busy),
      .i_alloc_stall     (alloc_stall),
      .i_alloc_wake      (alloc_wake),
      .i_alloc_available (alloc_available),
      .i_alloc_exhausted (alloc_exhausted),
      .o_bank_awake      (bank_powered_up),
      .o_bank_draining   (bank_draining),
      .o_bank_drain_start(bank_drain_start),
      .o_bank_waking     (bank_waking),
      .o_bank_shutdown   (bank_shutdown),
      .o_bank_on         (bank_awake),
      .o_bank_restart    (bank_restart),
      .o_bank_state      (bank_state),
      .o_bank_write_wait (bank_write_wait)
  );

  // Allocate only from the allocation set, and access no waking or shut-down bank
`ifndef SYNTHESIS
  logic power_checks_on;

  ism_check_enable u_power_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (core_rst_n),
      .o_enable(power_checks_on)
  );

  a_alloc_in_set :
  assert property (@(posedge i_clk) disable iff (!core_rst_n || !power_checks_on)
      alloc_valid |-> bank_powered_up[alloc_bank] && !bank_draining[alloc_bank])
  else $error("%m: page allocated from bank %0d outside the allocation set", alloc_bank);

  a_no_access_waking :
  assert property (@(posedge i_clk) disable iff (!core_rst_n || !power_checks_on)
      ((data_busy | link_busy | list_busy) & (bank_waking | bank_shutdown)) == '0)
  else
    $error(
        "%m: access to a waking or shut-down bank %b",
        (data_busy | link_busy | list_busy) & (bank_waking | bank_shutdown)
    );

  // Count one edge since reset, the longest look-back below. The checks that look back wait
  // for it, so that none of them compares a value from before a reset.
  logic look_back_on;

  ism_look_back u_look_back (
      .i_clk  (i_clk),
      .i_rst_n(core_rst_n),
      .o_on   (look_back_on)
  );

  a_link_access_powered :
  assert property (@(posedge i_clk) disable iff (!core_rst_n || !power_checks_on || !look_back_on)
      (link_access_valid & $past(
      bank_waking | bank_shutdown
  )) == '0)
  else $error("%m: link access to a waking or shut-down bank");

  a_data_access_powered :
  assert property (@(posedge i_clk) disable iff (!core_rst_n || !power_checks_on)
      (bank_access & (bank_waking | bank_shutdown)) == '0)
  else $error("%m: data access to a waking or shut-down bank");
`endif


  // Link memory, with the link errors of one cycle for the register file
  ism_csr_pkg::event_count_t link_corrected;
  ism_csr_pkg::event_count_t link_uncorrectable;

  ism_link u_link (
      .i_clk                  (i_clk),
      .i_rst_n                (core_rst_n),
      .i_bank_on              (bank_awake),
      .i_bank_awake           (bank_powered_up),
      .i_bank_draining        (bank_draining),
      .i_reclaim_share        (settings.reclaim_share),
      .i_light_sleep_idle     (settings.light_sleep_idle),
      .i_scrub_interval       (scrub_interval),
      .i_inject               (link_inject),
      .i_bump                 (bank_bump),
      .i_chain_valid          (chain_valid),
      .i_chain_page           (chain_page),
      .i_chain_next           (chain_next),
      .i_chain_tag            (chain_tag),
      .o_chain_ready          (chain_ready),
      .o_chain_done           (chain_done),
      .o_chain_done_tag       (chain_done_tag),
      .i_walk_valid           (walk_link_valid),
      .i_walk_page            (walk_link_page),
      .i_walk_scheduled       (walk_link_scheduled),
      .o_walk_ready           (walk_link_ready),
      .o_walk_rvalid          (walk_link_rvalid),
      .o_walk_next            (walk_link_next),
      .o_walk_uncorrectable   (walk_link_uncorrectable),
      .i_list_valid           (list_valid),
      .i_list_write           (list_write),
      .i_list_null            (list_null),
      .i_list_index           (list_index),
      .i_list_wdata           (list_wdata),
      .o_list_ready           (list_ready),
      .o_list_rvalid          (list_rvalid),
      .o_list_rdata           (list_rdata),
      .o_list_uncorrectable   (list_uncorrectable),
      .i_reclaim_valid        (reclaim_link_valid),
      .i_reclaim_page         (reclaim_link_page),
      .i_reclaim_busy         (reclaim_pending),
      .o_reclaim_ready        (reclaim_link_ready),
      .o_reclaim_rvalid       (reclaim_link_rvalid),
      .o_reclaim_next         (reclaim_link_next),
      .o_reclaim_uncorrectable(reclaim_link_uncorrectable),
      .o_access_valid         (link_access_valid),
      .o_access_kind          (link_access_kind),
      .o_corrected            (link_corrected),
      .o_uncorrectable        (link_uncorrectable),
      .o_error_valid          (link_error_valid),
      .o_error_capture        (link_error_capture),
      .o_scrub_pass           (scrub_pass),
      .o_scrub_uncorrectable  (scrub_uncorrectable),
      .o_inject_done          (link_inject_done),
      .o_light_sleep          (link_light_sleep),
      .o_bank_busy            (link_busy)
  );

  // Packet data banks
  ism_bank u_bank (
      .i_clk             (i_clk),
      .i_rst_n           (core_rst_n),
      .i_shutdown        (bank_shutdown),
      .i_write_wait      (bank_write_wait),
      .i_light_sleep_idle(settings.light_sleep_idle),
      .o_write_ready     (bank_write_ready),
      .o_write_asleep    (bank_write_asleep),
      .i_write_valid     (bank_write_valid),
      .i_write_page      (bank_write_page),
      .i_write_data      (bank_write_data),
      .i_read_valid      (read_valid),
      .i_read_page       (read_page),
      .i_read_prio       (read_prio),
      .o_read_ready      (read_ready),
      .o_read_rvalid     (read_rvalid),
      .o_read_data       (read_data),
      .o_light_sleep     (bank_light_sleep),
      .o_access          (bank_access),
      .o_busy            (data_busy)
  );

  // Queues, frame state and scheduler interface
  ism_queue u_queue (
      .i_clk                 (i_clk),
      .i_rst_n               (core_rst_n),
      .i_open                (core_open),
      .i_settings            (settings),
      .i_enqueue_valid       (enqueue_valid),
      .i_enqueue_frame       (enqueue_frame),
      .o_enqueue_ready       (enqueue_ready),
      .o_enqueue_backlog     (enqueue_backlog),
      .i_writer_state        (writer_state),
      .i_writer_limit        (writer_limit),
      .i_writer_end_valid    (writer_end_valid),
      .i_writer_end          (writer_end),
      .o_writer_end_ready    (writer_end_ready),
      .o_writer_end_notify   (writer_end_notify),
      .o_writer_end_notice   (writer_end_notice),
      .i_deq_valid           (i_deq_valid),
      .i_deq_class           (i_deq_class),
      .o_deq_ready           (deq_ready),
      .o_q_nonempty          (q_nonempty),
      .o_q_head_length       (o_q_head_length),
      .o_q_head_bound        (o_q_head_bound),
      .i_walker_idle         (walker_idle),
      .o_walk_valid          (walk_valid),
      .o_walk                (walk),
      .o_walk_lone_valid     (walk_lone_valid),
      .o_walk_lone           (walk_lone),
      .i_finish_valid        (finish_valid),
      .i_finish_head         (finish_head),
      .i_finish_aborted      (finish_aborted),
      .i_finish_cut          (finish_cut),
      .i_finish_src          (finish_src),
      .i_finish_lone         (finish_lone),
      .o_finish_ready        (finish_ready),
      .o_release_count_valid (release_count_valid),
      .o_release_count_pages (release_count_pages),
      .o_release_valid       (release_valid),
      .o_release             (release_frame),
      .i_release_ready       (release_ready),
      .i_flush_start         (flush_start),
      .i_flush_queue         (flush_queue),
      .o_flush_status        (flush_status),
      .o_flush_done          (flush_done),
      .o_flushed_valid       (flushed_valid),
      .o_flushed_queue       (flushed_queue),
      .o_copy_pool_drop_valid(copy_pool_drop_valid),
      .o_copy_pool_drop_queue(copy_pool_drop_queue),
      .o_charge_return_valid (queue_return_valid),
      .o_charge_return       (queue_return),
      .o_flush_cut_valid     (flush_cut_valid),
      .o_flush_cut_src       (flush_cut_src),
      .o_flush_cut_dest      (flush_cut_dest),
      .o_flush_cut_head      (flush_cut_head),
      .o_flush_cut_lone      (flush_cut_lone)
  );

  // Egress walkers
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_egress
    tx_user_t tx_user;

    ism_egress #(
        .PORT(port)
    ) u_egress (
        .i_clk               (i_clk),
        .i_rst_n             (core_rst_n),
        .o_idle              (walker_idle[port]),
        .i_walk_valid        (walk_valid[port]),
        .i_walk              (walk[port]),
        .i_lone_valid        (walk_lone_valid[port]),
        .i_lone              (walk_lone[port]),
        .i_writer_state      (writer_state),
        .i_writer_end_notify (writer_end_notify),
        .i_writer_end_notice (writer_end_notice),
        .o_read_valid        (read_valid[port]),
        .o_read_page         (read_page[port]),
        .o_read_prio         (read_prio[port]),
        .i_read_ready        (read_ready[port]),
        .i_read_rvalid       (read_rvalid[port]),
        .i_read_data         (read_data[port]),
        .o_link_valid        (walk_link_valid[port]),
        .o_link_page         (walk_link_page[port]),
        .o_link_scheduled    (walk_link_scheduled[port]),
        .i_link_ready        (walk_link_ready[port]),
        .i_link_rvalid       (walk_link_rvalid[port]),
        .i_link_next         (walk_link_next[port]),
        .i_link_uncorrectable(walk_link_uncorrectable[port]),
        .o_free_valid        (free_valid[port]),
        .o_free_page         (free_page[port]),
        .o_free_head         (free_head[port]),
        .i_free_ready        (free_ready[port]),
        .o_left_valid        (walker_left_valid[port]),
        .o_left_pages        (walker_left_pages[port]),
        .o_finish_valid      (finish_valid[port]),
        .o_finish_head       (finish_head[port]),
        .o_finish_aborted    (finish_aborted[port]),
        .o_finish_cut        (finish_cut[port]),
        .o_finish_src        (finish_src[port]),
        .o_finish_lone       (finish_lone[port]),
        .i_finish_ready      (finish_ready[port]),
        .o_tx_tvalid         (tx_tvalid[port]),
        .i_tx_tready         (i_tx_tready[port]),
        .o_tx_tdata          (o_tx_tdata[port]),
        .o_tx_tkeep          (o_tx_tkeep[port]),
        .o_tx_tlast          (o_tx_tlast[port]),
        .o_tx_tuser          (tx_user),
        .o_return_valid      (return_valid[port]),
        .o_return            (return_charge[port]),
        .o_held_valid        (held_valid[port]),
        .o_held_pages        (held_pages[port]),
        .o_held_free         (held_free[port])
    );

    assign o_tx_tuser[port] = tx_user;
  end

  // Show every queue empty while the core is closed
  assign o_q_nonempty = q_nonempty & {NUM_QUEUES{core_open && i_rst_n}};

  // Close the stream and scheduler ports on the reset input itself, so they are closed even
  // before the first clock edge of a power-up reset
  assign o_tx_tvalid  = tx_tvalid & {NUM_PORTS{core_rst_n && i_rst_n}};
  assign o_deq_ready  = deq_ready & {NUM_PORTS{i_rst_n}};

  // Reclaim
  ism_reclaim u_reclaim (
      .i_clk               (i_clk),
      .i_rst_n             (core_rst_n),
      .i_release_valid     (release_valid),
      .i_release           (release_frame),
      .o_release_ready     (release_ready),
      .i_discard_valid     (discard_valid),
      .i_discard           (discard),
      .o_discard_ready     (discard_ready),
      .o_link_valid        (reclaim_link_valid),
      .o_link_page         (reclaim_link_page),
      .i_link_ready        (reclaim_link_ready),
      .i_link_rvalid       (reclaim_link_rvalid),
      .i_link_next         (reclaim_link_next),
      .i_link_uncorrectable(reclaim_link_uncorrectable),
      .o_free_valid        (free_valid[FREE_SOURCE_RECLAIM]),
      .o_free_page         (free_page[FREE_SOURCE_RECLAIM]),
      .o_free_head         (free_head[FREE_SOURCE_RECLAIM]),
      .i_free_ready        (free_ready[FREE_SOURCE_RECLAIM]),
      .o_busy              (reclaim_busy),
      .o_pending           (reclaim_pending),
      .o_uncorrectable     (reclaim_uncorrectable),
      .o_left_pages        (reclaim_left_pages)
  );

  // Admission
  ism_admit u_admit (
      .i_clk                  (i_clk),
      .i_rst_n                (core_rst_n),
      .i_settings             (admit_settings),
      .i_shared_limit         (shared_limit),
      .i_backlog              (enqueue_backlog),
      .i_free_count           (free_count),
      .i_cell_valid           (admit_valid),
      .i_cell_port            (admit_port),
      .i_cell_first           (admit_first),
      .i_cell_last            (admit_last),
      .i_cell_discard         (admit_discard),
      .i_cell_cut_through     (admit_cut_through),
      .i_cell_port_map        (admit_port_map),
      .i_cell_class           (admit_class),
      .i_cell_color           (admit_color),
      .i_flush_cut_valid      (admit_flush_cut_valid),
      .i_flush_cut_src        (admit_flush_cut_src),
      .i_flush_cut_dest       (admit_flush_cut_dest),
      .i_flush_cut_tag        (admit_flush_cut_tag),
      .i_flush_cut_lone       (admit_flush_cut_lone),
      .o_decision_valid       (decision_valid),
      .o_copies               (decision_copies),
      .o_refused              (decision_refused),
      .o_refused_reason       (decision_reason),
      .o_ingress_cells        (decision_ingress_cells),
      .o_flush_cut            (decision_flush_cut),
      .o_held                 (decision_held),
      .o_cut_valid            (admit_cut_valid),
      .o_cut_src              (admit_cut_src),
      .o_cut_dest             (admit_cut_dest),
      .o_cut_uncharged        (admit_cut_uncharged),
      .i_return_valid         (return_valid),
      .i_return               (return_charge),
      .i_flush_return_valid   (queue_return_valid),
      .i_flush_return         (queue_return),
      .i_release_count_valid  (release_count_valid),
      .i_release_count_pages  (release_count_pages),
      .i_discard_valid        (discard_valid),
      .i_discard_ready        (discard_ready),
      .i_discard_pages        (discard.cells),
      .i_held_valid           (held_valid),
      .i_held_pages           (held_pages),
      .i_held_free            (held_free),
      .i_walker_left_valid    (walker_left_valid),
      .i_walker_left_pages    (walker_left_pages),
      .i_reclaim_free_valid   (free_valid[FREE_SOURCE_RECLAIM]),
      .i_reclaim_free_ready   (free_ready[FREE_SOURCE_RECLAIM]),
      .i_reclaim_left_valid   (reclaim_uncorrectable),
      .i_reclaim_left_pages   (reclaim_left_pages),
      .i_sweep_free_valid     (free_valid[FREE_SOURCE_SWEEP]),
      .i_sweep_free_ready     (free_ready[FREE_SOURCE_SWEEP]),
      .i_writer_end_notify    (writer_end_notify),
      .i_writer_end_uncharged (writer_end_notice.uncharged_pages),
      .i_reclaim_busy         (reclaim_busy),
      .i_release_valid        (release_valid),
      .i_walker_idle          (walker_idle),
      .i_alloc_stall          (alloc_stall),
      .i_bank_awake           (bank_powered_up),
      .i_reclaim_share        (settings.reclaim_share),
      .i_candidate_reservation(candidate_reservation),
      .o_candidate_use        (candidate_use),
      .o_candidate_valid      (candidate_valid),
      .o_shared_use           (shared_use),
      .o_uncharged            (uncharged_pages),
      .o_reserved_use         (reserved_use),
      .o_queue_depth          (queue_depth),
      .o_ingress_shared       (ingress_shared)
  );

  // Register file
  logic                  counter_valid;
  logic [APB_ADDR_W-1:0] counter_addr;
  logic                  counter_clear;
  logic                  counter_ready;
  logic [          47:0] counter_data;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  ism_csr u_csr (
      .i_pclk                   (i_pclk),
      .i_prst_n                 (apb_rst_n),
      .i_psel                   (i_psel),
      .i_penable                (i_penable),
      .i_pwrite                 (i_pwrite),
      .i_paddr                  (i_paddr),
      .i_pwdata                 (i_pwdata),
      .i_pstrb                  (i_pstrb),
      .i_pprot                  (i_pprot),
      .o_prdata                 (prdata),
      .o_pready                 (pready),
      .o_pslverr                (pslverr),
      .i_clk                    (i_clk),
      .i_rst_n                  (core_rst_n),
      .i_open                   (core_open),
      .o_settings               (settings),
      .o_admit_settings         (admit_settings),
      .o_shared_limit           (shared_limit),
      .o_power_settings         (power_settings),
      .o_scrub_interval         (scrub_interval),
      .o_sweep_timeout          (sweep_timeout),
      .o_candidate_reservation  (candidate_reservation),
      .i_candidate_use          (candidate_use),
      .i_candidate_valid        (candidate_valid),
      .o_sweep_start            (sweep_start),
      .o_flush_start            (flush_start),
      .o_flush_queue            (flush_queue),
      .o_link_inject            (link_inject),
      .i_link_inject_done       (link_inject_done),
      .i_free_count             (free_count),
      .i_shared_use             (shared_use),
      .i_uncharged              (uncharged_pages),
      .i_reserved_use           (reserved_use),
      .i_reclaim_busy           (reclaim_busy),
      .i_backlog                (enqueue_backlog),
      .i_epoch                  (current_epoch),
      .i_bank_awake             (bank_awake),
      .i_bank_draining          (bank_draining),
      .i_bank_light_sleep       (bank_light_sleep),
      .i_bank_rebuild           (audit_rebuilding),
      .i_link_light_sleep       (link_light_sleep),
      .i_bank_free_count        (bank_free_count),
      .i_audit_irq_event        (audit_irq_event),
      .i_link_corrected         (link_corrected),
      .i_link_uncorrectable     (link_uncorrectable),
      .i_link_capture_valid     (link_error_valid),
      .i_link_capture           (link_error_capture),
      .i_scrub_pass             (scrub_pass),
      .i_page_fault_allocs      (fault_allocs),
      .i_page_fault_frees       (fault_free),
      .i_page_fault_valid       (fault_valid),
      .i_page_fault_free        (fault_is_free),
      .i_page_fault_page        (fault_page),
      .i_audit_mismatch         (audit_mismatch),
      .i_audit_allocated        (16'(audit_allocated)),
      .i_flush_status           (flush_status),
      .i_ingress_shared         (ingress_shared),
      .i_queue_depth            (queue_depth),
      .i_alloc_stall            (alloc_stall),
      .i_alloc_exhausted        (alloc_exhausted),
      .i_walk_link_rvalid       (walk_link_rvalid),
      .i_walk_link_uncorrectable(walk_link_uncorrectable),
      .i_list_rvalid            (list_rvalid),
      .i_list_uncorrectable     (list_uncorrectable),
      .i_reclaim_uncorrectable  (reclaim_uncorrectable),
      .i_scrub_uncorrectable    (scrub_uncorrectable),
      .i_flush_done             (flush_done),
      .i_copy_pool_drop_valid   (copy_pool_drop_valid),
      .i_cell_valid             (cell_valid),
      .i_cell_ready             (cell_ready),
      .i_cell_info              (cell_info),
      .i_ingress_error          (ingress_error),
      .i_tx_tvalid              (o_tx_tvalid),
      .i_tx_tready              (i_tx_tready),
      .i_tx_tlast               (o_tx_tlast),
      .i_tx_tuser               (o_tx_tuser),
      .i_sweep_busy             (sweep_busy),
      .i_sweep_done             (sweep_done),
      .i_sweep_blocked          (sweep_blocked),
      .i_sweep_freed            (sweep_freed),
      .o_counter_valid          (counter_valid),
      .o_counter_addr           (counter_addr),
      .o_counter_clear          (counter_clear),
      .i_counter_ready          (counter_ready),
      .i_counter_data           (counter_data),
      .o_irq                    (irq)
  );

  // Close the register port on the APB reset input itself
  assign o_pready  = pready && i_presetn;
  assign o_pslverr = pslverr && i_presetn;
  assign o_prdata  = i_presetn ? prdata : '0;
  assign o_irq     = irq && i_rst_n;

  // Statistics
  ism_stats u_stats (
      .i_clk                 (i_clk),
      .i_rst_n               (core_rst_n),
      .i_request_discard     (admit_discard),
      .i_request_port_map    (admit_port_map),
      .i_request_class       (admit_class),
      .i_request_last        (admit_last),
      .i_decision_valid      (decision_valid),
      .i_cell_copies         (decision_copies),
      .i_cell_refused        (decision_refused),
      .i_cell_refused_reason (decision_reason),
      .i_copy_pool_drop_valid(copy_pool_drop_valid),
      .i_copy_pool_drop_queue(copy_pool_drop_queue),
      .i_flush_valid         (flushed_valid),
      .i_flush_queue         (flushed_queue),
      .i_queue_depth         (queue_depth),
      .i_bank_state          (bank_state),
      .i_bank_light_sleep    (bank_light_sleep),
      .i_link_light_sleep    (link_light_sleep),
      .i_counter_valid       (counter_valid),
      .i_counter_addr        (counter_addr),
      .i_counter_clear       (counter_clear),
      .o_counter_ready       (counter_ready),
      .o_counter_data        (counter_data)
  );

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (core_rst_n),
      .o_enable(checks_on)
  );

  // Free plus allocated pages equal the total, unless a list is rebuilt or a fault was refused
  logic fault_seen_r;

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      fault_seen_r <= 1'b0;
    end else if (fault_valid) begin
      fault_seen_r <= 1'b1;
    end
  end

  a_pages_conserved :
  assert property (@(posedge i_clk) disable iff (!core_rst_n || !checks_on || !look_back_on)
      (audit_rebuilding == '0) && ($past(
      audit_rebuilding
  ) == '0) && !fault_valid &&
      !fault_seen_r |-> checked_free_count + audit_allocated == PAGE_COUNT_W'(NUM_PAGES))
  else $error("%m: %0d free and %0d allocated pages", checked_free_count, audit_allocated);

  a_rebuild_agrees :
  assert property (@(posedge i_clk) disable iff (!core_rst_n || !checks_on || !look_back_on)
      (bank_rebuilding & ~audit_rebuilding & ~$past(
      rebuild_start
  )) == '0)
  else $error("%m: allocator rebuilds a bank the audit does not");
`endif

endmodule
