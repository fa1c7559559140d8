// Register file

module ism_csr
  import ism_pkg::*;
  import ism_csr_pkg::*;
(
    // APB side
    input  logic                  i_pclk,
    input  logic                  i_prst_n,
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection is ignored, as the specification allows
    input  logic [           2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Core side
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,

    // Active settings
    output settings_t              o_settings,
    output admit_settings_t        o_admit_settings,
    output setting_t               o_shared_limit,
    output power_settings_t        o_power_settings,
    output setting_t               o_scrub_interval,
    output logic            [31:0] o_sweep_timeout,

    // Commit against admission
    output setting_t [NUM_QUEUES-1:0] o_candidate_reservation,
    input  setting_t                  i_candidate_use,
    input  logic                      i_candidate_valid,

    // Commands
    output logic          o_sweep_start,
    output logic          o_flush_start,
    output queue_t        o_flush_queue,
    output logic   [31:0] o_link_inject,
    input  logic          i_link_inject_done,

    // Status
    input logic         [PAGE_COUNT_W-1:0]                   i_free_count,
    input setting_t                                          i_shared_use,
    input setting_t                                          i_uncharged,
    input setting_t                                          i_reserved_use,
    input logic                                              i_reclaim_busy,
    input logic                                              i_backlog,
    input logic                                              i_epoch,
    input logic         [   NUM_BANKS-1:0]                   i_bank_awake,
    input logic         [   NUM_BANKS-1:0]                   i_bank_draining,
    input logic         [   NUM_BANKS-1:0]                   i_bank_light_sleep,
    input logic         [   NUM_BANKS-1:0]                   i_bank_rebuild,
    input logic         [   NUM_BANKS-1:0]                   i_link_light_sleep,
    input logic         [   NUM_BANKS-1:0][BANK_COUNT_W-1:0] i_bank_free_count,
    input logic         [       IRQ_W-1:0]                   i_audit_irq_event,
    input event_count_t                                      i_link_corrected,
    input event_count_t                                      i_link_uncorrectable,
    input logic                                              i_link_capture_valid,
    input logic         [            31:0]                   i_link_capture,
    input logic                                              i_scrub_pass,
    input event_count_t                                      i_page_fault_allocs,
    input logic                                              i_page_fault_frees,
    input logic                                              i_page_fault_valid,
    input logic                                              i_page_fault_free,
    input page_t                                             i_page_fault_page,
    input logic                                              i_audit_mismatch,
    input logic         [            15:0]                   i_audit_allocated,
    input logic         [            31:0]                   i_flush_status,
    input setting_t     [   NUM_PORTS-1:0]                   i_ingress_shared,
    input setting_t     [  NUM_QUEUES-1:0]                   i_queue_depth,

    // Raw status events, registered here
    input logic                                      i_alloc_stall,
    input logic                                      i_alloc_exhausted,
    input logic       [NUM_PORTS-1:0]                i_walk_link_rvalid,
    input logic       [NUM_PORTS-1:0]                i_walk_link_uncorrectable,
    input logic       [NUM_BANKS-1:0]                i_list_rvalid,
    input logic       [NUM_BANKS-1:0]                i_list_uncorrectable,
    input logic                                      i_reclaim_uncorrectable,
    input logic                                      i_scrub_uncorrectable,
    input logic                                      i_flush_done,
    input logic                                      i_copy_pool_drop_valid,
    input logic       [NUM_PORTS-1:0]                i_cell_valid,
    input logic       [NUM_PORTS-1:0]                i_cell_ready,
    input cell_info_t [NUM_PORTS-1:0]                i_cell_info,
    input logic       [NUM_PORTS-1:0][          2:0] i_ingress_error,
    input logic       [NUM_PORTS-1:0]                i_tx_tvalid,
    input logic       [NUM_PORTS-1:0]                i_tx_tready,
    input logic       [NUM_PORTS-1:0]                i_tx_tlast,
    input logic       [NUM_PORTS-1:0][TX_USER_W-1:0] i_tx_tuser,
    input logic                                      i_sweep_busy,
    input logic                                      i_sweep_done,
    input logic                                      i_sweep_blocked,
    input logic       [         15:0]                i_sweep_freed,

    // 48-bit counters of the statistics unit
    output logic                  o_counter_valid,
    output logic [APB_ADDR_W-1:0] o_counter_addr,
    output logic                  o_counter_clear,
    input  logic                  i_counter_ready,
    input  logic [          47:0] i_counter_data,

    output logic o_irq
);

  // APB side, four-phase level handshake into the core on two channels in turn
  channels_t       request;
  logic            request_write;
  address_t        request_address;
  word_t           request_wdata;
  logic      [3:0] request_strobe;
  channels_t       acknowledge;
  logic            response_error;
  word_t           response_rdata;

  ism_csr_apb u_apb (
      .i_pclk       (i_pclk),
      .i_prst_n     (i_prst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_request    (request),
      .o_write      (request_write),
      .o_address    (request_address),
      .o_wdata      (request_wdata),
      .o_strobe     (request_strobe),
      .i_acknowledge(acknowledge),
      .i_error      (response_error),
      .i_rdata      (response_rdata),
      .i_open       (i_open)
  );

  // Core side of the handshake
  logic  access;
  logic  access_done;
  logic  access_error;
  word_t access_rdata;

  ism_csr_bridge u_bridge (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_open       (i_open),
      .i_request    (request),
      .o_acknowledge(acknowledge),
      .o_error      (response_error),
      .o_rdata      (response_rdata),
      .o_access     (access),
      .i_done       (access_done),
      .i_error      (access_error),
      .i_rdata      (access_rdata)
  );

  // Status events
  logic                              stall;
  logic         [    IRQ_W-1:0]      irq_event;
  event_count_t                      list_cuts;
  logic         [         31:0]      sweep_status;
  logic         [NUM_PORTS-1:0][3:0] rx_error;
  logic         [NUM_PORTS-1:0]      tx_aborted;

  ism_csr_events u_events (
      .i_clk                    (i_clk),
      .i_rst_n                  (i_rst_n),
      .i_alloc_stall            (i_alloc_stall),
      .i_alloc_exhausted        (i_alloc_exhausted),
      .i_walk_link_rvalid       (i_walk_link_rvalid),
      .i_walk_link_uncorrectable(i_walk_link_uncorrectable),
      .i_list_rvalid            (i_list_rvalid),
      .i_list_uncorrectable     (i_list_uncorrectable),
      .i_reclaim_uncorrectable  (i_reclaim_uncorrectable),
      .i_scrub_uncorrectable    (i_scrub_uncorrectable),
      .i_link_corrected         (i_link_corrected),
      .i_flush_done             (i_flush_done),
      .i_copy_pool_drop_valid   (i_copy_pool_drop_valid),
      .i_cell_valid             (i_cell_valid),
      .i_cell_ready             (i_cell_ready),
      .i_cell_info              (i_cell_info),
      .i_ingress_error          (i_ingress_error),
      .i_tx_tvalid              (i_tx_tvalid),
      .i_tx_tready              (i_tx_tready),
      .i_tx_tlast               (i_tx_tlast),
      .i_tx_tuser               (i_tx_tuser),
      .i_sweep_busy             (i_sweep_busy),
      .i_sweep_done             (i_sweep_done),
      .i_sweep_blocked          (i_sweep_blocked),
      .i_epoch                  (i_epoch),
      .i_sweep_freed            (i_sweep_freed),
      .o_stall                  (stall),
      .o_irq_event              (irq_event),
      .o_list_cuts              (list_cuts),
      .o_sweep_status           (sweep_status),
      .o_rx_error               (rx_error),
      .o_tx_aborted             (tx_aborted)
  );

  // Registers
  logic        setting_write;
  logic  [7:0] setting_word;
  logic        setting_active;
  word_t       setting_rdata;
  logic        apply;
  logic        cancel;
  logic        locked;
  word_t       commit_status;
  logic        commit_refused;
  logic        commit_applied;

  ism_csr_regs u_regs (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_open              (i_open),
      .i_access            (access),
      .i_write             (request_write),
      .i_address           (request_address),
      .i_wdata             (request_wdata),
      .i_strobe            (request_strobe),
      .o_done              (access_done),
      .o_error             (access_error),
      .o_rdata             (access_rdata),
      .o_setting_write     (setting_write),
      .o_setting_word      (setting_word),
      .o_setting_active    (setting_active),
      .i_setting_rdata     (setting_rdata),
      .o_apply             (apply),
      .o_cancel            (cancel),
      .i_locked            (locked),
      .i_commit_status     (commit_status),
      .i_commit_refused    (commit_refused),
      .i_commit_applied    (commit_applied),
      .o_sweep_start       (o_sweep_start),
      .o_sweep_timeout     (o_sweep_timeout),
      .o_flush_start       (o_flush_start),
      .o_flush_queue       (o_flush_queue),
      .o_link_inject       (o_link_inject),
      .i_link_inject_done  (i_link_inject_done),
      .i_free_count        (i_free_count),
      .i_shared_use        (i_shared_use),
      .i_uncharged         (i_uncharged),
      .i_reserved_use      (i_reserved_use),
      .i_stall             (stall),
      .i_reclaim_busy      (i_reclaim_busy),
      .i_backlog           (i_backlog),
      .i_epoch             (i_epoch),
      .i_rebuild           (i_bank_rebuild != '0),
      .i_bank_awake        (i_bank_awake),
      .i_bank_draining     (i_bank_draining),
      .i_bank_light_sleep  (i_bank_light_sleep),
      .i_bank_rebuild      (i_bank_rebuild),
      .i_link_light_sleep  (i_link_light_sleep),
      .i_bank_free_count   (i_bank_free_count),
      .i_irq_event         (irq_event | i_audit_irq_event),
      .i_link_corrected    (i_link_corrected),
      .i_link_uncorrectable(i_link_uncorrectable),
      .i_link_capture_valid(i_link_capture_valid),
      .i_link_capture      (i_link_capture),
      .i_scrub_pass        (i_scrub_pass),
      .i_list_cuts         (list_cuts),
      .i_page_fault_allocs (i_page_fault_allocs),
      .i_page_fault_frees  (i_page_fault_frees),
      .i_page_fault_valid  (i_page_fault_valid),
      .i_page_fault_free   (i_page_fault_free),
      .i_page_fault_page   (i_page_fault_page),
      .i_audit_mismatch    (i_audit_mismatch),
      .i_audit_allocated   (i_audit_allocated),
      .i_sweep_status      (sweep_status),
      .i_flush_status      (i_flush_status),
      .i_rx_error          (rx_error),
      .i_tx_aborted        (tx_aborted),
      .i_ingress_shared    (i_ingress_shared),
      .i_queue_depth       (i_queue_depth),
      .o_counter_valid     (o_counter_valid),
      .o_counter_addr      (o_counter_addr),
      .o_counter_clear     (o_counter_clear),
      .i_counter_ready     (i_counter_ready),
      .i_counter_data      (i_counter_data),
      .o_irq               (o_irq)
  );

  // Settings and commit
  ism_csr_settings u_settings (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_write                (setting_write),
      .i_word                 (setting_word),
      .i_active               (setting_active),
      .i_wdata                (request_wdata),
      .i_strobe               (request_strobe),
      .o_rdata                (setting_rdata),
      .i_apply                (apply),
      .i_cancel               (cancel),
      .o_locked               (locked),
      .o_commit_status        (commit_status),
      .o_refused              (commit_refused),
      .o_applied              (commit_applied),
      .i_candidate_use        (i_candidate_use),
      .i_candidate_valid      (i_candidate_valid),
      .o_settings             (o_settings),
      .o_admit_settings       (o_admit_settings),
      .o_shared_limit         (o_shared_limit),
      .o_power_settings       (o_power_settings),
      .o_scrub_interval       (o_scrub_interval),
      .o_candidate_reservation(o_candidate_reservation)
  );

endmodule
