// Register file unit testbench top

module ism_csr_tb
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pclk,
    input logic i_presetn,

    // APB4, named for the bus model
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    output logic o_open,

    output settings_t                        o_settings,
    output admit_settings_t                  o_admit_settings,
    output setting_t                         o_shared_limit,
    output power_settings_t                  o_power_settings,
    output setting_t                         o_scrub_interval,
    output logic            [          31:0] o_sweep_timeout,
    output setting_t        [NUM_QUEUES-1:0] o_candidate_reservation,
    input  setting_t                         i_candidate_use,
    input  logic                             i_candidate_valid,
    output logic                             o_sweep_start,
    output logic                             o_flush_start,
    output queue_t                           o_flush_queue,
    output logic            [          31:0] o_link_inject,
    input  logic                             i_link_inject_done,

    input logic                      [PAGE_COUNT_W-1:0]                   i_free_count,
    input setting_t                                                       i_shared_use,
    input setting_t                                                       i_uncharged,
    input setting_t                                                       i_reserved_use,
    input logic                                                           i_stall,
    input logic                                                           i_reclaim_busy,
    input logic                                                           i_backlog,
    input logic                                                           i_epoch,
    input logic                      [   NUM_BANKS-1:0]                   i_bank_awake,
    input logic                      [   NUM_BANKS-1:0]                   i_bank_draining,
    input logic                      [   NUM_BANKS-1:0]                   i_bank_light_sleep,
    input logic                      [   NUM_BANKS-1:0]                   i_bank_rebuild,
    input logic                      [   NUM_BANKS-1:0]                   i_link_light_sleep,
    input logic                      [   NUM_BANKS-1:0][BANK_COUNT_W-1:0] i_bank_free_count,
    input logic                      [       IRQ_W-1:0]                   i_irq_event,
    input ism_csr_pkg::event_count_t                                      i_link_corrected,
    input ism_csr_pkg::event_count_t                                      i_link_uncorrectable,
    input logic                                                           i_link_capture_valid,
    input logic                      [            31:0]                   i_link_capture,
    input logic                                                           i_scrub_pass,
    input ism_csr_pkg::event_count_t                                      i_list_cuts,
    input ism_csr_pkg::event_count_t                                      i_page_fault_allocs,
    input logic                                                           i_page_fault_frees,
    input logic                                                           i_page_fault_valid,
    input logic                                                           i_page_fault_free,
    input page_t                                                          i_page_fault_page,
    input logic                                                           i_audit_mismatch,
    input logic                      [            15:0]                   i_audit_allocated,
    input logic                      [            31:0]                   i_sweep_status,
    input logic                      [            31:0]                   i_flush_status,
    input logic                      [   NUM_PORTS-1:0][             3:0] i_rx_error,
    input logic                      [   NUM_PORTS-1:0]                   i_tx_aborted,
    input setting_t                  [   NUM_PORTS-1:0]                   i_ingress_shared,
    input setting_t                  [  NUM_QUEUES-1:0]                   i_queue_depth,

    output logic                  o_counter_valid,
    output logic [APB_ADDR_W-1:0] o_counter_addr,
    output logic                  o_counter_clear,
    input  logic                  i_counter_ready,
    input  logic [          47:0] i_counter_data,

    output logic o_irq
);

  // Reset synchronizers and initialization, as at the top level
  logic core_rst_n;
  logic apb_rst_n;

  ism_reset_sync #(
      .STAGES     (2),
      .INIT_CYCLES(INIT_CYCLES)
  ) u_core_reset_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(core_rst_n),
      .o_open (o_open)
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

  // Turn the event inputs into the raw signals that the register file registers: a count of cut
  // lists into that many banks, a missing destination into a first cell without one, and an
  // aborted frame into the last beat of an aborted frame. Interrupt events go in beside those of
  // the audit, which are not registered.
  logic       [NUM_BANKS-1:0]                list_cut;
  logic       [NUM_PORTS-1:0]                no_destination;
  cell_info_t [NUM_PORTS-1:0]                cell_info;
  logic       [NUM_PORTS-1:0][          2:0] ingress_error;
  logic       [NUM_PORTS-1:0][TX_USER_W-1:0] tx_user;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      list_cut[bank] = 32'(bank) < 32'(i_list_cuts);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      no_destination[port] = i_rx_error[port][3];
      cell_info[port] = '0;
      cell_info[port].first = 1'b1;
      ingress_error[port] = i_rx_error[port][2:0];
      tx_user[port] = TX_USER_W'(tx_user_t'{abort: 1'b1, default: '0});
    end
  end

  ism_csr u_csr (
      .i_pclk                   (i_pclk),
      .i_prst_n                 (apb_rst_n),
      .i_psel                   (apb_psel),
      .i_penable                (apb_penable),
      .i_pwrite                 (apb_pwrite),
      .i_paddr                  (apb_paddr),
      .i_pwdata                 (apb_pwdata),
      .i_pstrb                  (apb_pstrb),
      .i_pprot                  (apb_pprot),
      .o_prdata                 (apb_prdata),
      .o_pready                 (apb_pready),
      .o_pslverr                (apb_pslverr),
      .i_clk                    (i_clk),
      .i_rst_n                  (core_rst_n),
      .i_open                   (o_open),
      .o_settings               (o_settings),
      .o_admit_settings         (o_admit_settings),
      .o_shared_limit           (o_shared_limit),
      .o_power_settings         (o_power_settings),
      .o_scrub_interval         (o_scrub_interval),
      .o_sweep_timeout          (o_sweep_timeout),
      .o_candidate_reservation  (o_candidate_reservation),
      .i_candidate_use          (i_candidate_use),
      .i_candidate_valid        (i_candidate_valid),
      .o_sweep_start            (o_sweep_start),
      .o_flush_start            (o_flush_start),
      .o_flush_queue            (o_flush_queue),
      .o_link_inject            (o_link_inject),
      .i_link_inject_done       (i_link_inject_done),
      .i_free_count             (i_free_count),
      .i_shared_use             (i_shared_use),
      .i_uncharged              (i_uncharged),
      .i_reserved_use           (i_reserved_use),
      .i_reclaim_busy           (i_reclaim_busy),
      .i_backlog                (i_backlog),
      .i_epoch                  (i_epoch),
      .i_bank_awake             (i_bank_awake),
      .i_bank_draining          (i_bank_draining),
      .i_bank_light_sleep       (i_bank_light_sleep),
      .i_bank_rebuild           (i_bank_rebuild),
      .i_link_light_sleep       (i_link_light_sleep),
      .i_bank_free_count        (i_bank_free_count),
      .i_audit_irq_event        (i_irq_event),
      .i_link_corrected         (i_link_corrected),
      .i_link_uncorrectable     (i_link_uncorrectable),
      .i_link_capture_valid     (i_link_capture_valid),
      .i_link_capture           (i_link_capture),
      .i_scrub_pass             (i_scrub_pass),
      .i_page_fault_allocs      (i_page_fault_allocs),
      .i_page_fault_frees       (i_page_fault_frees),
      .i_page_fault_valid       (i_page_fault_valid),
      .i_page_fault_free        (i_page_fault_free),
      .i_page_fault_page        (i_page_fault_page),
      .i_audit_mismatch         (i_audit_mismatch),
      .i_audit_allocated        (i_audit_allocated),
      .i_flush_status           (i_flush_status),
      .i_ingress_shared         (i_ingress_shared),
      .i_queue_depth            (i_queue_depth),
      .i_alloc_stall            (i_stall),
      .i_alloc_exhausted        (1'b1),
      .i_walk_link_rvalid       ('0),
      .i_walk_link_uncorrectable('0),
      .i_list_rvalid            (list_cut),
      .i_list_uncorrectable     (list_cut),
      .i_reclaim_uncorrectable  (1'b0),
      .i_scrub_uncorrectable    (1'b0),
      .i_flush_done             (1'b0),
      .i_copy_pool_drop_valid   (1'b0),
      .i_cell_valid             (no_destination),
      .i_cell_ready             ('1),
      .i_cell_info              (cell_info),
      .i_ingress_error          (ingress_error),
      .i_tx_tvalid              (i_tx_aborted),
      .i_tx_tready              ('1),
      .i_tx_tlast               ('1),
      .i_tx_tuser               (tx_user),
      .i_sweep_busy             (i_sweep_status[0]),
      .i_sweep_done             (i_sweep_status[1]),
      .i_sweep_blocked          (i_sweep_status[2]),
      .i_sweep_freed            (i_sweep_status[31:16]),
      .o_counter_valid          (o_counter_valid),
      .o_counter_addr           (o_counter_addr),
      .o_counter_clear          (o_counter_clear),
      .i_counter_ready          (i_counter_ready),
      .i_counter_data           (i_counter_data),
      .o_irq                    (o_irq)
  );

endmodule
