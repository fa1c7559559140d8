// Register file core-side registers

module ism_csr_regs
  import ism_pkg::*;
  import ism_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,

    // Access from the bridge, request fields held during the access
    input  logic           i_access,
    input  logic           i_write,
    input  address_t       i_address,
    input  word_t          i_wdata,
    input  logic     [3:0] i_strobe,
    output logic           o_done,
    output logic           o_error,
    output word_t          o_rdata,

    // Settings block
    output logic        o_setting_write,
    output logic  [7:0] o_setting_word,
    output logic        o_setting_active,
    input  word_t       i_setting_rdata,
    output logic        o_apply,
    output logic        o_cancel,
    input  logic        i_locked,
    input  word_t       i_commit_status,
    input  logic        i_commit_refused,
    input  logic        i_commit_applied,

    // Commands
    output logic          o_sweep_start,
    output logic   [31:0] o_sweep_timeout,
    output logic          o_flush_start,
    output queue_t        o_flush_queue,
    output logic   [31:0] o_link_inject,
    input  logic          i_link_inject_done,

    // Status
    input logic         [PAGE_COUNT_W-1:0]                   i_free_count,
    input setting_t                                          i_shared_use,
    input setting_t                                          i_uncharged,
    input setting_t                                          i_reserved_use,
    input logic                                              i_stall,
    input logic                                              i_reclaim_busy,
    input logic                                              i_backlog,
    input logic                                              i_epoch,
    input logic                                              i_rebuild,
    input logic         [   NUM_BANKS-1:0]                   i_bank_awake,
    input logic         [   NUM_BANKS-1:0]                   i_bank_draining,
    input logic         [   NUM_BANKS-1:0]                   i_bank_light_sleep,
    input logic         [   NUM_BANKS-1:0]                   i_bank_rebuild,
    input logic         [   NUM_BANKS-1:0]                   i_link_light_sleep,
    input logic         [   NUM_BANKS-1:0][BANK_COUNT_W-1:0] i_bank_free_count,
    input logic         [       IRQ_W-1:0]                   i_irq_event,
    input event_count_t                                      i_link_corrected,
    input event_count_t                                      i_link_uncorrectable,
    input logic                                              i_link_capture_valid,
    input word_t                                             i_link_capture,
    input logic                                              i_scrub_pass,
    input event_count_t                                      i_list_cuts,
    input event_count_t                                      i_page_fault_allocs,
    input logic                                              i_page_fault_frees,
    input logic                                              i_page_fault_valid,
    input logic                                              i_page_fault_free,
    input page_t                                             i_page_fault_page,
    input logic                                              i_audit_mismatch,
    input logic         [            15:0]                   i_audit_allocated,
    input word_t                                             i_sweep_status,
    input word_t                                             i_flush_status,
    input logic         [   NUM_PORTS-1:0][             3:0] i_rx_error,
    input logic         [   NUM_PORTS-1:0]                   i_tx_aborted,
    input setting_t     [   NUM_PORTS-1:0]                   i_ingress_shared,
    input setting_t     [  NUM_QUEUES-1:0]                   i_queue_depth,

    // 48-bit counters of the statistics unit
    output logic            o_counter_valid,
    output address_t        o_counter_addr,
    output logic            o_counter_clear,
    input  logic            i_counter_ready,
    input  logic     [47:0] i_counter_data,

    output logic o_irq
);

  localparam word_t LINK_CAPTURE_MASK = 32'hC007FFFF;
  localparam word_t LINK_INJECT_MASK = 32'h8007FFFF;
  localparam word_t SWEEP_STATUS_MASK = 32'hFFFF000F;
  localparam word_t FLUSH_STATUS_MASK = 32'hFFFF7F03;
  localparam word_t SWEEP_TIMEOUT_RESET = 32'h00100000;
  localparam int LINK_INJECT_ARM = 31;
  localparam int SWEEP_STATUS_BUSY = 0;
  localparam int CAPTURE_VALID = 31;
  localparam int CAPTURE_FREE = 30;
  localparam int FLUSH_QUEUE_W = 7;
  localparam int PORT_EVENTS = 5;
  localparam int PORT_TX_ABORTED = 4;
  localparam logic [IRQ_W-1:0] IRQ_INTERNAL = IRQ_W'((1 << IRQ_COMMIT_REFUSED) | (1 << IRQ_COMMIT_APPLIED)
                                                     | (1 << IRQ_PAGE_STALL));

  typedef enum logic [2:0] {
    GROUP_NONE,
    GROUP_GLOBAL,
    GROUP_SETTING,
    GROUP_PORT,
    GROUP_DEPTH,
    GROUP_COUNTER,
    GROUP_HOLD
  } group_e;

  function automatic word_t saturate_count(word_t value, logic event_valid);
    return event_valid && value != '1 ? value + 32'd1 : value;
  endfunction

  // Add the events of one cycle, which several banks or sources can report together
  function automatic word_t saturate_add(word_t value, event_count_t events);
    logic [APB_DATA_W:0] sum;
    sum = {1'b0, value} + (APB_DATA_W + 1)'(events);
    return sum[APB_DATA_W] ? '1 : sum[APB_DATA_W-1:0];
  endfunction

  function automatic logic [15:0] saturate_half(logic [15:0] value, event_count_t events);
    logic [16:0] sum;
    sum = {1'b0, value} + 17'(events);
    return sum[16] ? '1 : sum[15:0];
  endfunction

  // Decode the held request
  logic   [7:0] word;
  logic         global_block;
  logic         setting_block;
  logic         port_block;
  logic         bank_block;
  logic         link_block;
  logic         queue_block;
  logic         counter_low;
  logic         counter_high;
  logic         depth_word;
  word_t        mask;
  logic         write;
  port_t        port;
  queue_t       queue;

  assign word = i_address[9:2];
  assign global_block = i_address[15:10] == '0;
  assign setting_block = i_address[15:12] == BLOCK_SHADOW || i_address[15:12] == BLOCK_ACTIVE;
  assign port_block = i_address[15:9] == BLOCK_PORT_COUNTERS;
  assign bank_block = i_address[15:9] == BLOCK_BANK_COUNTERS;
  assign link_block = i_address[15:9] == BLOCK_LINK_COUNTERS;
  assign queue_block = i_address[15:14] == BLOCK_QUEUE_COUNTERS;
  assign depth_word = queue_block && 32'(i_address[6:2]) == QUEUE_WORD_DEPTH;
  assign counter_low = (bank_block || link_block || (queue_block && !depth_word)) && !i_address[2];
  assign counter_high = (bank_block || link_block || (queue_block && !depth_word)) && i_address[2];
  assign mask = lane_mask(i_strobe);
  assign write = i_access && i_write;
  assign port = port_t'(i_address[8:5]);
  assign queue = queue_t'(i_address[13:7]);

  function automatic logic global_write(logic write_valid, logic [7:0] write_word,
                                        logic [7:0] target);
    return write_valid && write_word == target;
  endfunction

  // Settings block access
  logic setting_refused;

  assign setting_refused = write && setting_block && i_address[15:12] == BLOCK_SHADOW && i_locked;
  assign o_setting_write = write && setting_block && i_address[15:12] == BLOCK_SHADOW && !i_locked;
  assign o_setting_word = word;
  assign o_setting_active = i_address[13];
  assign o_apply = global_write(
      write && global_block, word, 8'(WORD_COMMIT)
  ) && i_strobe[0] && i_wdata[0];
  assign o_cancel = global_write(
      write && global_block, word, 8'(WORD_COMMIT)
  ) && i_strobe[0] && i_wdata[1];

  // Global, link, sweep and flush registers
  word_t              stall_cycles_r;
  word_t              link_corrected_r;
  word_t              link_uncorrectable_r;
  word_t              link_capture_r;
  word_t              link_inject_r;
  word_t              scrub_passes_r;
  word_t              list_cuts_r;
  logic   [     15:0] page_faults_alloc_r;
  logic   [     15:0] page_faults_free_r;
  word_t              page_capture_r;
  word_t              sweep_timeout_r;
  logic               sweep_auto_r;
  logic               sweep_wanted_r;
  logic               audit_mismatch_r;
  logic               sweep_start_r;
  logic               flush_start_r;
  queue_t             flush_queue_r;
  logic               flush_refused_r;
  logic   [IRQ_W-1:0] irq_status_r;
  logic   [IRQ_W-1:0] irq_enable_r;
  logic               irq_r;

  word_t              stall_cycles_nxt;
  word_t              link_corrected_nxt;
  word_t              link_uncorrectable_nxt;
  word_t              link_capture_nxt;
  word_t              link_inject_nxt;
  word_t              scrub_passes_nxt;
  word_t              list_cuts_nxt;
  word_t              page_faults_nxt;
  word_t              page_capture_nxt;
  word_t              sweep_timeout_nxt;
  logic               sweep_auto_nxt;
  logic               sweep_wanted_nxt;
  logic               sweep_taken;
  logic               sweep_auto_start;
  logic               audit_mismatch_nxt;
  logic               sweep_start_nxt;
  logic               flush_start_nxt;
  queue_t             flush_queue_nxt;
  logic               flush_refused_nxt;
  logic   [IRQ_W-1:0] irq_status_nxt;
  logic   [IRQ_W-1:0] irq_enable_nxt;
  logic   [IRQ_W-1:0] irq_raised;

  // Clear the written lanes of a WC register
  function automatic word_t clear_lanes(word_t value, logic [7:0] write_word, logic [7:0] target,
                                        logic write_valid, word_t lanes);
    return global_write(write_valid, write_word, target) ? value & ~lanes : value;
  endfunction

  // Count with and without the clear, and let the address decode only select. The decode of the
  // held request otherwise sits in front of the 32-bit increment.
  function automatic word_t count_or_clear(word_t value, logic clear, word_t lanes,
                                           logic event_valid);
    word_t kept;
    word_t cleared;
    kept = saturate_count(value, event_valid);
    cleared = saturate_count(value & ~lanes, event_valid);
    return clear ? cleared : kept;
  endfunction

  function automatic word_t add_or_clear(word_t value, logic clear, word_t lanes,
                                         event_count_t events);
    word_t kept;
    word_t cleared;
    kept = saturate_add(value, events);
    cleared = saturate_add(value & ~lanes, events);
    return clear ? cleared : kept;
  endfunction

  always_comb begin
    logic                      global_access;
    word_t                     page_faults;
    word_t                     page_faults_kept;
    word_t                     page_faults_cleared;
    word_t                     capture;
    logic  [FLUSH_QUEUE_W-1:0] flush_queue;
    global_access = write && global_block;

    // Counters, cleared lanes first so that a same-cycle event counts
    stall_cycles_nxt = count_or_clear(
        stall_cycles_r, global_write(global_access, word, 8'(WORD_STALL_CYCLES)), mask, i_stall);
    link_corrected_nxt = add_or_clear(
      link_corrected_r,
      global_write(
        global_access, word, 8'(WORD_LINK_CORRECTED)
      ),
      mask,
      i_link_corrected
    );
    link_uncorrectable_nxt = add_or_clear(
      link_uncorrectable_r,
      global_write(
        global_access, word, 8'(WORD_LINK_UNCORRECTABLE)
      ),
      mask,
      i_link_uncorrectable
    );
    scrub_passes_nxt =
        count_or_clear(scrub_passes_r, global_write(global_access, word, 8'(WORD_SCRUB_PASSES)),
                       mask, i_scrub_pass);
    list_cuts_nxt = add_or_clear(list_cuts_r, global_write(global_access, word, 8'(WORD_LIST_CUTS)),
                                 mask, i_list_cuts);
    page_faults = {page_faults_free_r, page_faults_alloc_r};
    page_faults_kept = {
      saturate_half(page_faults[31:16], event_count_t'(i_page_fault_frees)),
      saturate_half(page_faults[15:0], i_page_fault_allocs)
    };
    page_faults = page_faults & ~mask;
    page_faults_cleared = {
      saturate_half(page_faults[31:16], event_count_t'(i_page_fault_frees)),
      saturate_half(page_faults[15:0], i_page_fault_allocs)
    };
    page_faults_nxt = global_write(global_access, word, 8'(WORD_PAGE_FAULTS)) ?
        page_faults_cleared : page_faults_kept;

    // Captures hold the first event after their valid bit is cleared
    capture = clear_lanes(link_capture_r, word, 8'(WORD_LINK_CAPTURE), global_access, mask);
    link_capture_nxt = capture;
    if (i_link_capture_valid && !capture[CAPTURE_VALID]) begin
      link_capture_nxt = (i_link_capture & LINK_CAPTURE_MASK) | (32'd1 << CAPTURE_VALID);
    end
    capture = clear_lanes(page_capture_r, word, 8'(WORD_PAGE_CAPTURE), global_access, mask);
    page_capture_nxt = capture;
    if (i_page_fault_valid && !capture[CAPTURE_VALID]) begin
      page_capture_nxt = 32'(i_page_fault_page);
      page_capture_nxt[CAPTURE_FREE] = i_page_fault_free;
      page_capture_nxt[CAPTURE_VALID] = 1'b1;
    end

    // Read-write registers; the block clears ARM once the corrupted write is done
    link_inject_nxt = link_inject_r;
    if (global_write(global_access, word, 8'(WORD_LINK_INJECT))) begin
      link_inject_nxt = ((link_inject_r & ~mask) | (i_wdata & mask)) & LINK_INJECT_MASK;
    end
    if (i_link_inject_done) begin
      link_inject_nxt[LINK_INJECT_ARM] = 1'b0;
    end
    sweep_timeout_nxt = sweep_timeout_r;
    if (global_write(global_access, word, 8'(WORD_SWEEP_TIMEOUT))) begin
      sweep_timeout_nxt = (sweep_timeout_r & ~mask) | (i_wdata & mask);
    end

    // Audit status, sticky until written with 1
    audit_mismatch_nxt = audit_mismatch_r;
    if (global_write(global_access, word, 8'(WORD_AUDIT_STATUS)) && i_strobe[0] && i_wdata[0]) begin
      audit_mismatch_nxt = 1'b0;
    end
    if (i_audit_mismatch) begin
      audit_mismatch_nxt = 1'b1;
    end

    // Automatic sweep: remember a walk or reclaim stopped by an uncorrectable link until a sweep
    // starts. A stop reported in the cycle that a sweep starts is kept for the next sweep.
    sweep_auto_nxt = sweep_auto_r;
    if (global_write(global_access, word, 8'(WORD_SWEEP_AUTO)) && i_strobe[0]) begin
      sweep_auto_nxt = i_wdata[0];
    end
    sweep_taken = sweep_start_r && !i_sweep_status[SWEEP_STATUS_BUSY];
    sweep_wanted_nxt = sweep_auto_r && (
        (sweep_wanted_r && !sweep_taken) ||
        i_irq_event[IRQ_WALK_UNCORRECTABLE] || i_irq_event[IRQ_RECLAIM_UNCORRECTABLE]);

    // Commands; a flush of a queue outside the build is refused here
    sweep_auto_start = sweep_auto_r && sweep_wanted_r && !sweep_start_r &&
        !i_sweep_status[SWEEP_STATUS_BUSY];
    sweep_start_nxt = (global_write(global_access, word, 8'(WORD_SWEEP_CTRL)) && i_strobe[0] &&
                       i_wdata[0]) || sweep_auto_start;
    flush_start_nxt = 1'b0;
    flush_queue_nxt = flush_queue_r;
    flush_refused_nxt = flush_refused_r;
    flush_queue = i_strobe[0] ? i_wdata[FLUSH_QUEUE_W-1:0] : '0;
    if (global_write(global_access, word, 8'(WORD_FLUSH_CTRL)) && i_strobe[3] && i_wdata[31]) begin
      if (32'(flush_queue) < NUM_QUEUES) begin
        flush_start_nxt   = 1'b1;
        flush_queue_nxt   = queue_t'(flush_queue);
        flush_refused_nxt = 1'b0;
      end else begin
        flush_refused_nxt = 1'b1;
      end
    end

    // Interrupts, an event wins over a clear in the same cycle
    irq_enable_nxt = irq_enable_r;
    if (global_write(global_access, word, 8'(WORD_IRQ_ENABLE))) begin
      irq_enable_nxt = (irq_enable_r & ~mask[IRQ_W-1:0]) | (i_wdata[IRQ_W-1:0] & mask[IRQ_W-1:0]);
    end
    irq_raised = i_irq_event & ~IRQ_INTERNAL;
    irq_raised[IRQ_COMMIT_REFUSED] = i_commit_refused;
    irq_raised[IRQ_COMMIT_APPLIED] = i_commit_applied;
    irq_raised[IRQ_PAGE_STALL] = i_stall;
    if (global_write(global_access, word, 8'(WORD_IRQ_SET))) begin
      irq_raised = irq_raised | (i_wdata[IRQ_W-1:0] & mask[IRQ_W-1:0]);
    end
    irq_status_nxt = irq_status_r;
    if (global_write(global_access, word, 8'(WORD_IRQ_STATUS))) begin
      irq_status_nxt = irq_status_r & ~(i_wdata[IRQ_W-1:0] & mask[IRQ_W-1:0]);
    end
    irq_status_nxt = irq_status_nxt | irq_raised;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_cycles_r       <= '0;
      link_corrected_r     <= '0;
      link_uncorrectable_r <= '0;
      link_capture_r       <= '0;
      link_inject_r        <= '0;
      scrub_passes_r       <= '0;
      list_cuts_r          <= '0;
      page_faults_alloc_r  <= '0;
      page_faults_free_r   <= '0;
      page_capture_r       <= '0;
      sweep_timeout_r      <= SWEEP_TIMEOUT_RESET;
      sweep_auto_r         <= 1'b0;
      sweep_wanted_r       <= 1'b0;
      audit_mismatch_r     <= 1'b0;
      sweep_start_r        <= 1'b0;
      flush_start_r        <= 1'b0;
      flush_queue_r        <= '0;
      flush_refused_r      <= 1'b0;
      irq_status_r         <= '0;
      irq_enable_r         <= '0;
      irq_r                <= 1'b0;
    end else begin
      stall_cycles_r       <= stall_cycles_nxt;
      link_corrected_r     <= link_corrected_nxt;
      link_uncorrectable_r <= link_uncorrectable_nxt;
      link_capture_r       <= link_capture_nxt;
      link_inject_r        <= link_inject_nxt;
      scrub_passes_r       <= scrub_passes_nxt;
      list_cuts_r          <= list_cuts_nxt;
      page_faults_alloc_r  <= page_faults_nxt[15:0];
      page_faults_free_r   <= page_faults_nxt[31:16];
      page_capture_r       <= page_capture_nxt;
      sweep_timeout_r      <= sweep_timeout_nxt;
      sweep_auto_r         <= sweep_auto_nxt;
      sweep_wanted_r       <= sweep_wanted_nxt;
      audit_mismatch_r     <= audit_mismatch_nxt;
      sweep_start_r        <= sweep_start_nxt;
      flush_start_r        <= flush_start_nxt;
      flush_queue_r        <= flush_queue_nxt;
      flush_refused_r      <= flush_refused_nxt;
      irq_status_r         <= irq_status_nxt;
      irq_enable_r         <= irq_enable_nxt;
      irq_r                <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_sweep_start = sweep_start_r;
  assign o_sweep_timeout = sweep_timeout_r;
  assign o_flush_start = flush_start_r;
  assign o_flush_queue = flush_queue_r;
  assign o_link_inject = link_inject_r;

  // The interrupt is low while the core is in reset or initializing
  assign o_irq = irq_r && i_open;

  // Per-port counters: tkeep gap, over length, error bit, no destination, then aborted copies
  word_t [NUM_PORTS-1:0][PORT_EVENTS-1:0] port_count_r;
  word_t [NUM_PORTS-1:0][PORT_EVENTS-1:0] port_count_nxt;

  always_comb begin
    for (int port_id = 0; port_id < NUM_PORTS; port_id++) begin
      for (int counter = 0; counter < PORT_EVENTS; counter++) begin
        logic  event_valid;
        word_t value;
        event_valid = counter == PORT_TX_ABORTED ? i_tx_aborted[port_id] : i_rx_error[port_id][counter];
        value = port_count_r[port_id][counter];
        if (write && port_block && 32'(i_address[8:5]) == port_id && 32'(i_address[4:2]) == counter) begin
          value = value & ~mask;
        end
        port_count_nxt[port_id][counter] = saturate_count(value, event_valid);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_count_r <= '0;
    end else begin
      port_count_r <= port_count_nxt;
    end
  end

  // Read the global block
  word_t global_rdata;

  always_comb begin
    global_rdata = '0;
    if (word[7:4] == 4'(WORD_BANK_FREE >> 4)) begin
      if (32'(word[3:0]) < NUM_BANKS) begin
        global_rdata = 32'(i_bank_free_count[bank_t'(word[3:0])]);
      end
    end else begin
      case (32'(word))
        WORD_ID: global_rdata = ID_VALUE;
        WORD_BUILD: global_rdata = BUILD_VALUE;
        WORD_COMMIT_STATUS: global_rdata = i_commit_status;
        WORD_STATUS: global_rdata = {28'b0, i_rebuild, i_epoch, i_backlog, i_reclaim_busy};
        WORD_FREE_PAGES: global_rdata = 32'(i_free_count);
        WORD_SHARED_USE: global_rdata = 32'(i_shared_use);
        WORD_UNCHARGED_PAGES: global_rdata = 32'(i_uncharged);
        WORD_RESERVED_USE: global_rdata = 32'(i_reserved_use);
        WORD_STALL_CYCLES: global_rdata = stall_cycles_r;
        WORD_IRQ_STATUS: global_rdata = 32'(irq_status_r);
        WORD_IRQ_ENABLE: global_rdata = 32'(irq_enable_r);
        WORD_LINK_CORRECTED: global_rdata = link_corrected_r;
        WORD_LINK_UNCORRECTABLE: global_rdata = link_uncorrectable_r;
        WORD_LINK_CAPTURE: global_rdata = link_capture_r;
        WORD_LINK_INJECT: global_rdata = link_inject_r;
        WORD_SCRUB_PASSES: global_rdata = scrub_passes_r;
        WORD_LIST_CUTS: global_rdata = list_cuts_r;
        WORD_PAGE_FAULTS: global_rdata = {page_faults_free_r, page_faults_alloc_r};
        WORD_PAGE_CAPTURE: global_rdata = page_capture_r;
        WORD_BANK_AWAKE: global_rdata = 32'(i_bank_awake);
        WORD_BANK_DRAINING: global_rdata = 32'(i_bank_draining);
        WORD_BANK_LIGHT_SLEEP: global_rdata = 32'(i_bank_light_sleep);
        WORD_BANK_REBUILD: global_rdata = 32'(i_bank_rebuild);
        WORD_LINK_LIGHT_SLEEP: global_rdata = 32'(i_link_light_sleep);
        WORD_SWEEP_TIMEOUT: global_rdata = sweep_timeout_r;
        WORD_SWEEP_STATUS: global_rdata = i_sweep_status & SWEEP_STATUS_MASK;
        WORD_AUDIT_STATUS: global_rdata = {31'b0, audit_mismatch_r};
        WORD_AUDIT_ALLOCATED: global_rdata = {16'b0, i_audit_allocated};
        WORD_SWEEP_AUTO: global_rdata = {31'b0, sweep_auto_r};
        WORD_FLUSH_STATUS:
        global_rdata = (i_flush_status & FLUSH_STATUS_MASK) | {30'b0, flush_refused_r, 1'b0};
        default: global_rdata = '0;
      endcase
    end
  end

  // Read the per-port block
  word_t port_rdata;

  always_comb begin
    port_rdata = '0;
    for (int port_id = 0; port_id < NUM_PORTS; port_id++) begin
      if (port == PORT_W'(port_id)) begin
        if (32'(i_address[4:2]) == PORT_WORD_INGRESS_SHARED) begin
          port_rdata = 32'(i_ingress_shared[port_id]);
        end
        for (int counter = 0; counter < PORT_EVENTS; counter++) begin
          if (32'(i_address[4:2]) == counter) begin
            port_rdata = port_count_r[port_id][counter];
          end
        end
      end
    end
  end

  // Read the queue depth
  word_t depth_rdata;

  always_comb begin
    depth_rdata = '0;
    for (int queue_id = 0; queue_id < NUM_QUEUES; queue_id++) begin
      if (queue == QUEUE_W'(queue_id)) begin
        depth_rdata = 32'(i_queue_depth[queue_id]);
      end
    end
  end

  // Access pipeline: decode and first read stage, then the response. Each group keeps its own
  // staged word, so the choice between the groups falls into the response.
  group_e group_r;
  logic respond_r;
  logic error_r;
  word_t global_rdata_r;
  word_t port_rdata_r;
  word_t depth_rdata_r;
  logic counter_valid_r;
  logic counter_clear_r;
  address_t counter_addr_r;
  word_t counter_data_r;
  logic [15:0] counter_high_r;
  group_e group_nxt;
  logic counter_start;
  logic counter_taken;

  // Start a counter access for a low word, on a read or on a write with any lane
  assign counter_start = i_access && counter_low && (!i_write || i_strobe != '0);
  assign counter_taken = counter_valid_r && i_counter_ready;

  always_comb begin
    group_nxt = GROUP_NONE;
    if (!i_write) begin
      if (global_block) begin
        group_nxt = GROUP_GLOBAL;
      end else if (setting_block) begin
        group_nxt = GROUP_SETTING;
      end else if (port_block) begin
        group_nxt = GROUP_PORT;
      end else if (depth_word) begin
        group_nxt = GROUP_DEPTH;
      end else if (counter_low) begin
        group_nxt = GROUP_COUNTER;
      end else if (counter_high) begin
        group_nxt = GROUP_HOLD;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      respond_r       <= 1'b0;
      error_r         <= 1'b0;
      group_r         <= GROUP_NONE;
      counter_valid_r <= 1'b0;
      counter_clear_r <= 1'b0;
      counter_high_r  <= '0;
    end else begin
      respond_r <= (i_access && !counter_start) || counter_taken;
      if (i_access) begin
        error_r <= setting_refused;
        group_r <= group_nxt;
      end
      if (counter_start) begin
        counter_valid_r <= 1'b1;
        counter_clear_r <= i_write;
      end else if (counter_taken) begin
        counter_valid_r <= 1'b0;
      end
      if (counter_taken && !counter_clear_r) begin
        counter_high_r <= i_counter_data[47:32];
      end
    end
  end

  // Data stages need no reset
  always_ff @(posedge i_clk) begin
    if (i_access) begin
      global_rdata_r <= global_rdata;
      port_rdata_r   <= port_rdata;
      depth_rdata_r  <= depth_rdata;
      counter_addr_r <= {i_address[15:3], 3'b000};
    end
    if (counter_taken) begin
      counter_data_r <= i_counter_data[31:0];
    end
  end

  assign o_counter_valid = counter_valid_r;
  assign o_counter_addr  = counter_addr_r;
  assign o_counter_clear = counter_clear_r;

  // Respond with the second read stage
  always_comb begin
    case (group_r)
      GROUP_GLOBAL: o_rdata = global_rdata_r;
      GROUP_PORT: o_rdata = port_rdata_r;
      GROUP_DEPTH: o_rdata = depth_rdata_r;
      GROUP_SETTING: o_rdata = i_setting_rdata;
      GROUP_COUNTER: o_rdata = counter_data_r;
      GROUP_HOLD: o_rdata = 32'(counter_high_r);
      default: o_rdata = '0;
    endcase
  end

  assign o_done  = respond_r;
  assign o_error = error_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_counter_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_counter_valid && !i_counter_ready |=> o_counter_valid && $stable(
      o_counter_addr
  ) && $stable(
      o_counter_clear
  ))
  else $error("%m: counter request dropped or changed before it was taken");

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_access |-> !respond_r && !counter_valid_r)
  else $error("%m: access started while another was in progress");

  a_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_access |-> address_mapped(
      i_address
  ))
  else $error("%m: access to an unmapped address");

  a_sweep_auto_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      sweep_auto_start |-> sweep_auto_r && !i_sweep_status[SWEEP_STATUS_BUSY])
  else $error("%m: automatic sweep started while disabled or while a sweep runs");

  // Count one edge since reset, the longest look-back below. The checks that look back wait
  // for it, so that none of them compares a value from before a reset.
  logic look_back_on;

  ism_look_back u_look_back (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (look_back_on)
  );

  a_irq_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on) irq_r == $past(
      |(irq_status_r & irq_enable_r)
  ))
  else $error("%m: interrupt out of step with status and enables");
`endif

endmodule
