// Status events for the register file

module ism_csr_events
  import ism_pkg::*;
  import ism_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Page waits of the write pipeline
    input logic i_alloc_stall,
    input logic i_alloc_exhausted,

    // Link and queue events
    input logic         [NUM_PORTS-1:0] i_walk_link_rvalid,
    input logic         [NUM_PORTS-1:0] i_walk_link_uncorrectable,
    input logic         [NUM_BANKS-1:0] i_list_rvalid,
    input logic         [NUM_BANKS-1:0] i_list_uncorrectable,
    input logic                         i_reclaim_uncorrectable,
    input logic                         i_scrub_uncorrectable,
    input event_count_t                 i_link_corrected,
    input logic                         i_flush_done,
    input logic                         i_copy_pool_drop_valid,

    // Ingress cells and errors
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the first flag and the port map of a cell are looked at
    input logic       [NUM_PORTS-1:0]      i_cell_valid,
    input logic       [NUM_PORTS-1:0]      i_cell_ready,
    input cell_info_t [NUM_PORTS-1:0]      i_cell_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [NUM_PORTS-1:0][2:0] i_ingress_error,

    // Egress streams
    input logic [NUM_PORTS-1:0]                i_tx_tvalid,
    input logic [NUM_PORTS-1:0]                i_tx_tready,
    input logic [NUM_PORTS-1:0]                i_tx_tlast,
    input logic [NUM_PORTS-1:0][TX_USER_W-1:0] i_tx_tuser,

    // Leak sweep
    input logic        i_sweep_busy,
    input logic        i_sweep_done,
    input logic        i_sweep_blocked,
    input logic        i_epoch,
    input logic [15:0] i_sweep_freed,

    // Events and status for the registers
    output logic                              o_stall,
    output logic         [    IRQ_W-1:0]      o_irq_event,
    output event_count_t                      o_list_cuts,
    output logic         [         31:0]      o_sweep_status,
    output logic         [NUM_PORTS-1:0][3:0] o_rx_error,
    output logic         [NUM_PORTS-1:0]      o_tx_aborted
);

  logic                         page_stall_r;
  logic         [    IRQ_W-1:0] irq_event_r;
  logic         [    IRQ_W-1:0] irq_event_nxt;
  logic         [NUM_PORTS-1:0] tx_aborted_r;
  logic         [NUM_PORTS-1:0] no_destination_r;
  logic         [NUM_PORTS-1:0] tx_abort;
  event_count_t                 list_cuts_r;

  // Decode the abort flag of each egress port
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_tx_abort
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the abort flag is counted
    tx_user_t tx_user;
    /* verilator lint_on UNUSEDSIGNAL */

    assign tx_user        = i_tx_tuser[port];
    assign tx_abort[port] = tx_user.abort;
  end

  // Collect the interrupt events of one cycle
  always_comb begin
    irq_event_nxt = '0;
    irq_event_nxt[IRQ_WALK_UNCORRECTABLE] = (i_walk_link_rvalid & i_walk_link_uncorrectable) != '0;
    irq_event_nxt[IRQ_LIST_UNCORRECTABLE] = (i_list_rvalid & i_list_uncorrectable) != '0;
    irq_event_nxt[IRQ_RECLAIM_UNCORRECTABLE] = i_reclaim_uncorrectable;
    irq_event_nxt[IRQ_SCRUB_UNCORRECTABLE] = i_scrub_uncorrectable;
    irq_event_nxt[IRQ_LINK_CORRECTED] = (i_link_corrected != '0);
    irq_event_nxt[IRQ_FLUSH_DONE] = i_flush_done;
    irq_event_nxt[IRQ_COPY_POOL_EMPTY] = i_copy_pool_drop_valid;
  end

  // Register the events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      page_stall_r     <= 1'b0;
      irq_event_r      <= '0;
      tx_aborted_r     <= '0;
      no_destination_r <= '0;
      list_cuts_r      <= '0;
    end else begin
      page_stall_r <= i_alloc_stall && i_alloc_exhausted;
      irq_event_r  <= irq_event_nxt;
      for (int port = 0; port < NUM_PORTS; port++) begin
        tx_aborted_r[port] <= i_tx_tvalid[port] && i_tx_tready[port] && i_tx_tlast[port] &&
            tx_abort[port];
        no_destination_r[port] <= i_cell_valid[port] && i_cell_ready[port] &&
            i_cell_info[port].first && (i_cell_info[port].user.port_map == '0);
      end
      // Count the free lists cut in one cycle, one for each bank
      list_cuts_r <= event_count_t'($countones(i_list_rvalid & i_list_uncorrectable));
    end
  end

  // Drive the events and status
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_rx_error[port] = {no_destination_r[port], i_ingress_error[port]};
    end
  end

  always_comb begin
    o_sweep_status        = '0;
    o_sweep_status[0]     = i_sweep_busy;
    o_sweep_status[1]     = i_sweep_done;
    o_sweep_status[2]     = i_sweep_blocked;
    o_sweep_status[3]     = i_epoch;
    o_sweep_status[31:16] = i_sweep_freed;
  end

  assign o_stall      = page_stall_r;
  assign o_irq_event  = irq_event_r;
  assign o_list_cuts  = list_cuts_r;
  assign o_tx_aborted = tx_aborted_r;

endmodule
