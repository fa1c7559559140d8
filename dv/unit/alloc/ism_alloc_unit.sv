// Allocator with its page audit, wired as in the top level

module ism_alloc_unit
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_BANKS-1:0] i_bank_awake,
    input logic [NUM_BANKS-1:0] i_bank_draining,
    input logic [NUM_BANKS-1:0] i_bank_drain_start,
    input logic [NUM_BANKS-1:0] i_bank_restart,

    output logic   [NUM_BANKS-1:0]                    o_alloc_available,
    output logic                                      o_alloc_exhausted,
    output logic   [NUM_BANKS-1:0][CACHE_LEVEL_W-1:0] o_alloc_level,
    output index_t [NUM_BANKS-1:0]                    o_alloc_index,
    input  logic                                      i_alloc_valid,
    input  bank_t                                     i_alloc_bank,

    input  logic  [NUM_FREE_SOURCES-1:0] i_free_valid,
    input  page_t [NUM_FREE_SOURCES-1:0] i_free_page,
    output logic  [NUM_FREE_SOURCES-1:0] o_free_ready,
    output logic                         o_free_check_valid,
    output page_t                        o_free_check_page,

    output logic   [NUM_BANKS-1:0] o_list_valid,
    output logic   [NUM_BANKS-1:0] o_list_write,
    output logic   [NUM_BANKS-1:0] o_list_null,
    output index_t [NUM_BANKS-1:0] o_list_index,
    output page_t  [NUM_BANKS-1:0] o_list_wdata,
    input  logic   [NUM_BANKS-1:0] i_list_ready,
    input  logic   [NUM_BANKS-1:0] i_list_rvalid,
    input  page_t  [NUM_BANKS-1:0] i_list_rdata,
    input  logic   [NUM_BANKS-1:0] i_list_uncorrectable,

    output logic [   NUM_BANKS-1:0][BANK_COUNT_W-1:0] o_bank_free_count,
    output logic [PAGE_COUNT_W-1:0]                   o_free_count,
    output logic [   NUM_BANKS-1:0]                   o_bank_busy,

    // Audit observation and sweep control
    input  logic                    i_sweep_start,
    output logic                    o_sweep_free_taken,
    output page_t                   o_sweep_free_page,
    output logic                    o_sweep_busy,
    output logic                    o_sweep_done,
    output logic [            15:0] o_sweep_freed,
    output logic [   NUM_BANKS-1:0] o_rebuilding,
    output logic                    o_rebuild_free_push,
    output logic                    o_free_refused,
    output logic                    o_audit_mismatch,
    output logic [PAGE_COUNT_W-1:0] o_audit_allocated,
    output logic [            31:0] o_fault_counts
);

  logic   [NUM_FREE_REQUESTERS-1:0]                   free_valid;
  page_t  [NUM_FREE_REQUESTERS-1:0]                   free_page;
  logic   [NUM_FREE_REQUESTERS-1:0]                   free_ready;
  logic                                               check_valid;
  page_t                                              check_page;
  logic                                               check_head;
  logic                                               verdict_valid;
  page_t                                              verdict_page;
  logic                                               verdict_refused;
  logic                                               verdict_push;
  logic   [          NUM_BANKS-1:0]                   entry_valid;
  index_t [          NUM_BANKS-1:0]                   entry_index;
  logic   [          NUM_BANKS-1:0]                   entry_ready;
  logic   [          NUM_BANKS-1:0]                   entry_done;
  logic   [          NUM_BANKS-1:0]                   entry_refused;
  index_t [          NUM_BANKS-1:0]                   entry_done_index;
  logic   [          NUM_BANKS-1:0]                   rebuild_start;
  logic   [          NUM_BANKS-1:0]                   rebuild_done;
  logic                                               rebuild_push_valid;
  page_t                                              rebuild_push_page;
  logic                                               rebuild_push_ready;
  logic                                               free_drain;
  logic                                               free_busy;
  logic   [          NUM_BANKS-1:0][BANK_COUNT_W-1:0] bank_bump;
  logic   [       PAGE_COUNT_W-1:0]                   checked_free_count;
  logic                                               epoch;
  /* verilator lint_off UNUSEDSIGNAL */
  // Observed through the audit's own outputs instead
  logic   [          NUM_BANKS-1:0]                   bank_rebuilding;
  logic                                               sweep_blocked;
  ism_csr_pkg::event_count_t                          fault_allocs;
  logic                                               fault_free;
  logic                                               fault_valid;
  logic                                               fault_is_free;
  page_t                                              fault_page;
  logic   [                   15:0]                   alloc_faults_r;
  logic   [                   15:0]                   free_faults_r;
  logic   [              IRQ_W-1:0]                   irq_event;
  /* verilator lint_on UNUSEDSIGNAL */

  assign free_valid[NUM_FREE_SOURCES-1:0] = i_free_valid;
  assign free_page[NUM_FREE_SOURCES-1:0]  = i_free_page;
  assign o_free_ready                     = free_ready[NUM_FREE_SOURCES-1:0];
  assign o_free_check_valid               = check_valid;
  assign o_free_check_page                = check_page;

  // Page of an allocation, as the write pipeline gives it to the audit
  page_t alloc_page;

  assign alloc_page = {i_alloc_bank, o_alloc_index[i_alloc_bank]};

  ism_alloc u_alloc (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_bank_awake        (i_bank_awake),
      .i_bank_draining     (i_bank_draining),
      .i_bank_drain_start  (i_bank_drain_start),
      .i_bank_restart      (i_bank_restart),
      .o_alloc_available   (o_alloc_available),
      .o_alloc_exhausted   (o_alloc_exhausted),
      .o_alloc_level       (o_alloc_level),
      .o_alloc_index       (o_alloc_index),
      .i_alloc_valid       (i_alloc_valid),
      .i_alloc_bank        (i_alloc_bank),
      .i_free_valid        (free_valid),
      .i_free_page         (free_page),
      .i_free_head         ('0),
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
      .o_list_valid        (o_list_valid),
      .o_list_write        (o_list_write),
      .o_list_null         (o_list_null),
      .o_list_index        (o_list_index),
      .o_list_wdata        (o_list_wdata),
      .i_list_ready        (i_list_ready),
      .i_list_rvalid       (i_list_rvalid),
      .i_list_rdata        (i_list_rdata),
      .i_list_uncorrectable(i_list_uncorrectable),
      .o_bank_free_count   (o_bank_free_count),
      .o_bank_bump         (bank_bump),
      .o_free_count        (o_free_count),
      .o_checked_free_count(checked_free_count),
      .o_bank_busy         (o_bank_busy)
  );

  ism_audit u_audit (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_bank_awake       (i_bank_awake),
      .i_bump             (bank_bump),
      .i_alloc_valid      (i_alloc_valid),
      .i_alloc_page       (alloc_page),
      .i_alloc_epoch      (epoch),
      .i_alloc_chained    (1'b1),
      .i_free_valid       (check_valid),
      .i_free_page        (check_page),
      .i_free_head        (check_head),
      .o_free_done        (verdict_valid),
      .o_free_page        (verdict_page),
      .o_free_refused     (verdict_refused),
      .o_free_push        (verdict_push),
      .i_entry_valid      (entry_valid),
      .i_entry_index      (entry_index),
      .o_entry_ready      (entry_ready),
      .o_entry_done       (entry_done),
      .o_entry_refused    (entry_refused),
      .o_entry_index      (entry_done_index),
      .i_free_count       (checked_free_count),
      .i_free_busy        (free_busy),
      .o_free_drain       (free_drain),
      .i_sweep_start      (i_sweep_start),
      .i_sweep_timeout    (32'h0010_0000),
      .i_epoch_writer     ('0),
      .o_sweep_free_valid (free_valid[FREE_SOURCE_SWEEP]),
      .o_sweep_free_page  (free_page[FREE_SOURCE_SWEEP]),
      .i_sweep_free_ready (free_ready[FREE_SOURCE_SWEEP]),
      .o_sweep_busy       (o_sweep_busy),
      .o_sweep_done       (o_sweep_done),
      .o_sweep_blocked    (sweep_blocked),
      .o_sweep_freed      (o_sweep_freed),
      .o_epoch            (epoch),
      .i_rebuild_start    (rebuild_start),
      .o_rebuilding       (o_rebuilding),
      .o_rebuild_done     (rebuild_done),
      .o_push_valid       (rebuild_push_valid),
      .o_push_page        (rebuild_push_page),
      .i_push_ready       (rebuild_push_ready),
      .o_audit_mismatch   (o_audit_mismatch),
      .o_audit_allocated  (o_audit_allocated),
      .o_fault_allocs     (fault_allocs),
      .o_fault_free       (fault_free),
      .o_fault_valid      (fault_valid),
      .o_fault_is_free    (fault_is_free),
      .o_fault_page       (fault_page),
      .o_irq_event        (irq_event)
  );

  // Count the page faults as the register file does, double frees in the upper half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_faults_r <= '0;
      free_faults_r  <= '0;
    end else begin
      alloc_faults_r <= alloc_faults_r + 16'(fault_allocs);
      free_faults_r  <= free_faults_r + 16'(fault_free);
    end
  end

  assign o_fault_counts      = {free_faults_r, alloc_faults_r};
  assign o_sweep_free_taken  = free_valid[FREE_SOURCE_SWEEP] && free_ready[FREE_SOURCE_SWEEP];
  assign o_sweep_free_page   = free_page[FREE_SOURCE_SWEEP];
  assign o_rebuild_free_push = verdict_valid && verdict_push;
  assign o_free_refused      = verdict_valid && verdict_refused;

endmodule
