// Page audit unit

module ism_audit
  import ism_pkg::*;
  import ism_csr_pkg::event_count_t;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_BANKS-1:0]                   i_bank_awake,
    input logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] i_bump,

    // Allocations, chained when the page follows another of its frame, with that frame's epoch
    input logic  i_alloc_valid,
    input page_t i_alloc_page,
    input logic  i_alloc_epoch,
    input logic  i_alloc_chained,

    // Frees, with their verdicts three cycles later
    input  logic  i_free_valid,
    input  page_t i_free_page,
    input  logic  i_free_head,
    output logic  o_free_done,
    output page_t o_free_page,
    output logic  o_free_refused,
    output logic  o_free_push,

    // Pages entering a bank's cache
    input  logic   [NUM_BANKS-1:0] i_entry_valid,
    input  index_t [NUM_BANKS-1:0] i_entry_index,
    output logic   [NUM_BANKS-1:0] o_entry_ready,
    output logic   [NUM_BANKS-1:0] o_entry_done,
    output logic   [NUM_BANKS-1:0] o_entry_refused,
    output index_t [NUM_BANKS-1:0] o_entry_index,

    // Allocator counts
    input  logic [PAGE_COUNT_W-1:0] i_free_count,
    input  logic                    i_free_busy,
    output logic                    o_free_drain,

    // Leak sweep, with the epochs that have an active cut-through writer
    input  logic         i_sweep_start,
    input  logic  [31:0] i_sweep_timeout,
    input  logic  [ 1:0] i_epoch_writer,
    output logic         o_sweep_free_valid,
    output page_t        o_sweep_free_page,
    input  logic         i_sweep_free_ready,
    output logic         o_sweep_busy,
    output logic         o_sweep_done,
    output logic         o_sweep_blocked,
    output logic  [15:0] o_sweep_freed,
    output logic         o_epoch,

    // Free-list rebuild
    input  logic  [NUM_BANKS-1:0] i_rebuild_start,
    output logic  [NUM_BANKS-1:0] o_rebuilding,
    output logic  [NUM_BANKS-1:0] o_rebuild_done,
    output logic                  o_push_valid,
    output page_t                 o_push_page,
    input  logic                  i_push_ready,

    // Page-count audit, high while a difference outlasts the hold
    output logic                    o_audit_mismatch,
    output logic [PAGE_COUNT_W-1:0] o_audit_allocated,

    // Page faults of one cycle, and the first of them, a double allocation before a double free
    output event_count_t o_fault_allocs,
    output logic         o_fault_free,
    output logic         o_fault_valid,
    output logic         o_fault_is_free,
    output page_t        o_fault_page,

    output logic [IRQ_W-1:0] o_irq_event
);

  localparam int PAGES_PER_WORD = (PAGES_PER_BANK >= 64) ? 32 : PAGES_PER_BANK / 2;
  localparam int WORDS = PAGES_PER_BANK / PAGES_PER_WORD;
  localparam int WORD_W = $clog2(WORDS);
  localparam int OFFSET_W = $clog2(PAGES_PER_WORD);
  localparam int AUDIT_HOLD = 8;
  localparam int HOLD_W = $clog2(AUDIT_HOLD + 1);
  localparam int BANK_SUM_W = $bits(event_count_t);

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [PAGES_PER_WORD-1:0] mask_t;
  typedef logic [PAGE_COUNT_W-1:0] page_count_t;

  typedef enum logic [1:0] {
    SWEEP_IDLE  = 2'd0,
    SWEEP_WAIT  = 2'd1,
    SWEEP_SCAN  = 2'd2,
    SWEEP_DRAIN = 2'd3
  } sweep_state_e;

  localparam int SETTLE_CYCLES = 3;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  function automatic word_t word_of(index_t index);
    return word_t'(index >> OFFSET_W);
  endfunction

  // Registered requests, the read stage of every bank
  logic                          alloc_read_r;
  logic                          alloc_load_r;
  logic                          alloc_update_r;
  page_t                         alloc_page_r;
  logic                          alloc_epoch;
  logic                          alloc_epoch_r;
  page_t                         alloc_load_page_r;
  page_t                         alloc_update_page_r;
  logic                          free_read_r;
  page_t                         free_page_r;
  logic                          free_head_r;
  logic                          free_load_head_r;
  logic                          free_update_head_r;
  logic                          free_load_r;
  page_t                         free_load_page_r;
  logic                          free_load_push_r;
  logic                          free_update_r;
  page_t                         free_update_page_r;
  logic                          free_update_push_r;
  logic                          free_read_push;

  // Bank outputs
  logic         [ NUM_BANKS-1:0] bank_alloc;
  logic         [ NUM_BANKS-1:0] bank_free;
  logic         [ NUM_BANKS-1:0] bank_alloc_refused;
  logic         [ NUM_BANKS-1:0] bank_free_done;
  logic         [ NUM_BANKS-1:0] bank_free_refused;
  logic         [ NUM_BANKS-1:0] bank_free_epoch;
  logic         [ NUM_BANKS-1:0] bank_rebuild_read;
  logic         [ NUM_BANKS-1:0] bank_rebuild_grant;
  logic         [ NUM_BANKS-1:0] bank_sweep_read;
  logic         [ NUM_BANKS-1:0] bank_sweep_grant;
  logic         [ NUM_BANKS-1:0] bank_scan_done;
  logic         [ NUM_BANKS-1:0] bank_scan_rebuild;
  mask_t        [ NUM_BANKS-1:0] bank_scan_allocated;
  mask_t        [ NUM_BANKS-1:0] bank_scan_epoch;

  // Scanners
  logic                          rebuild_start;
  bank_t                         rebuild_start_bank;
  logic                          rebuild_read;
  bank_t                         rebuild_read_bank;
  word_t                         rebuild_read_word;
  logic                          rebuild_result;
  mask_t                         rebuild_mask;
  logic                          rebuild_busy;
  bank_t                         rebuild_bank;
  logic         [      WORD_W:0] rebuild_granted;
  logic                          rebuild_finished;
  logic         [ NUM_BANKS-1:0] rebuild_pending_r;
  logic         [ NUM_BANKS-1:0] rebuild_pending_nxt;
  logic         [ NUM_BANKS-1:0] rebuild_lowest;

  logic                          sweep_read;
  bank_t                         sweep_read_bank;
  word_t                         sweep_read_word;
  logic                          sweep_result;
  mask_t                         sweep_mask;
  logic                          sweep_scan_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  // The sweep scanner shares the rebuild scanner's module, and no free rule needs its position
  bank_t                         sweep_scan_bank;
  logic         [      WORD_W:0] sweep_granted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          sweep_finished;

  // Sweep control
  sweep_state_e                  sweep_state_r;
  sweep_state_e                  sweep_state_nxt;
  logic                          epoch_r;
  logic                          epoch_nxt;
  logic         [          31:0] sweep_wait_r;
  logic         [          31:0] sweep_wait_nxt;
  logic                          sweep_done_r;
  logic                          sweep_done_nxt;
  logic                          sweep_blocked_r;
  logic                          sweep_blocked_nxt;
  logic         [          15:0] sweep_freed_r;
  logic         [          15:0] sweep_freed_nxt;
  logic                          sweep_scan_start;
  logic                          sweep_end_done;
  logic                          sweep_end_blocked;
  logic         [  SETTLE_W-1:0] settle_r;
  logic         [  SETTLE_W-1:0] settle_nxt;
  logic                          frame_start;
  logic                          frame_end;
  logic                          old_epoch_clear;
  page_count_t  [           1:0] live_r;
  page_count_t  [           1:0] live_nxt;

  // Counts and faults
  page_count_t                   marked_r;
  page_count_t                   marked_nxt;
  logic         [           1:0] alloc_flight;
  logic         [           1:0] alloc_flight_held;
  logic         [PAGE_COUNT_W:0] allocated_sum;
  logic         [PAGE_COUNT_W:0] allocated_sum_more;
  page_count_t                   allocated_held;
  page_count_t                   allocated_more;
  page_count_t                   allocated_r;
  page_count_t                   allocated_nxt;
  logic         [    HOLD_W-1:0] hold_r;
  logic         [    HOLD_W-1:0] hold_nxt;
  logic                          mismatch_r;
  logic                          mismatch_raise;
  logic                          counts_differ;
  logic                          alloc_refused;
  logic                          free_refused;
  logic                          free_epoch;
  logic         [BANK_SUM_W-1:0] double_allocs;
  logic         [ NUM_BANKS-1:0] entry_refused_lowest;
  logic                          fault_seen;
  logic         [     IRQ_W-1:0] irq_event_r;
  logic         [     IRQ_W-1:0] irq_event_nxt;
  logic                          fault_free;
  page_t                         fault_page;
  event_count_t                  fault_allocs_r;
  logic                          fault_free_r;
  logic                          fault_valid_r;
  logic                          fault_is_free_r;
  page_t                         fault_page_r;

  // Mark a frame's first page with the current epoch, in which the frame is counted, and every
  // later page with the epoch of its frame
  assign alloc_epoch = i_alloc_chained ? i_alloc_epoch : epoch_r;

  // Register requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_read_r <= 1'b0;
      alloc_load_r <= 1'b0;
      alloc_update_r <= 1'b0;
      free_read_r <= 1'b0;
      free_load_r <= 1'b0;
      free_update_r <= 1'b0;
    end else begin
      alloc_read_r <= i_alloc_valid;
      alloc_load_r <= alloc_read_r;
      alloc_update_r <= alloc_load_r;
      free_read_r <= i_free_valid;
      free_load_r <= free_read_r;
      free_update_r <= free_load_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      alloc_page_r  <= i_alloc_page;
      alloc_epoch_r <= alloc_epoch;
    end
    if (i_free_valid) begin
      free_page_r <= i_free_page;
      free_head_r <= i_free_head;
    end
    if (alloc_read_r) begin
      alloc_load_page_r <= alloc_page_r;
    end
    alloc_update_page_r <= alloc_load_page_r;
    if (free_read_r) begin
      free_load_page_r <= free_page_r;
      free_load_push_r <= free_read_push;
      free_load_head_r <= free_head_r;
    end
    if (free_load_r) begin
      free_update_page_r <= free_load_page_r;
      free_update_push_r <= free_load_push_r;
      free_update_head_r <= free_load_head_r;
    end
  end

  // Push a free into a bank under rebuild only once the scan has read its word
  assign free_read_push = rebuild_busy && (rebuild_bank == page_bank(
      free_page_r
  )) && ({1'b0, word_of(
      page_index(free_page_r)
  )} < rebuild_granted);

  // Banks
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_alloc[bank] = alloc_read_r && (page_bank(alloc_page_r) == bank_t'(bank));
      bank_free[bank] = free_read_r && (page_bank(free_page_r) == bank_t'(bank));
      bank_rebuild_read[bank] = rebuild_read && (rebuild_read_bank == bank_t'(bank));
      bank_sweep_read[bank] = sweep_read && (sweep_read_bank == bank_t'(bank));
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    ism_audit_bank #(
        .PAGES_PER_WORD(PAGES_PER_WORD)
    ) u_bank (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_awake         (i_bank_awake[bank]),
        .i_alloc_valid   (bank_alloc[bank]),
        .i_alloc_index   (page_index(alloc_page_r)),
        .i_alloc_epoch   (alloc_epoch_r),
        .o_alloc_refused (bank_alloc_refused[bank]),
        .i_free_valid    (bank_free[bank]),
        .i_free_index    (page_index(free_page_r)),
        .o_free_done     (bank_free_done[bank]),
        .o_free_refused  (bank_free_refused[bank]),
        .o_free_epoch    (bank_free_epoch[bank]),
        .i_entry_valid   (i_entry_valid[bank]),
        .i_entry_index   (i_entry_index[bank]),
        .o_entry_ready   (o_entry_ready[bank]),
        .o_entry_done    (o_entry_done[bank]),
        .o_entry_refused (o_entry_refused[bank]),
        .o_entry_index   (o_entry_index[bank]),
        .i_rebuild_read  (bank_rebuild_read[bank]),
        .i_rebuild_word  (rebuild_read_word),
        .o_rebuild_grant (bank_rebuild_grant[bank]),
        .i_sweep_read    (bank_sweep_read[bank]),
        .i_sweep_word    (sweep_read_word),
        .o_sweep_grant   (bank_sweep_grant[bank]),
        .o_scan_done     (bank_scan_done[bank]),
        .o_scan_rebuild  (bank_scan_rebuild[bank]),
        .o_scan_allocated(bank_scan_allocated[bank]),
        .o_scan_epoch    (bank_scan_epoch[bank])
    );
  end

  // Free verdicts
  assign alloc_refused = (bank_alloc_refused != '0);
  assign free_refused = (bank_free_refused != '0);

  assign o_free_done = free_update_r;
  assign o_free_page = free_update_page_r;
  assign o_free_refused = free_refused;
  assign o_free_push = free_update_r && !free_refused && free_update_push_r;
  assign free_epoch = ((bank_free_done & bank_free_epoch) != '0);

  // Collect scan words: the rebuild wants free pages, the sweep allocated pages of the old epoch
  always_comb begin
    rebuild_result = 1'b0;
    rebuild_mask = '0;
    sweep_result = 1'b0;
    sweep_mask = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_scan_done[bank] && bank_scan_rebuild[bank]) begin
        rebuild_result = 1'b1;
        rebuild_mask |= ~bank_scan_allocated[bank];
      end
      if (bank_scan_done[bank] && !bank_scan_rebuild[bank]) begin
        sweep_result = 1'b1;
        sweep_mask |= bank_scan_allocated[bank] &
            (epoch_r ? ~bank_scan_epoch[bank] : bank_scan_epoch[bank]);
      end
    end
  end

  // Rebuild one bank at a time, lowest first
  assign rebuild_lowest = rebuild_pending_r & (~rebuild_pending_r + NUM_BANKS'(1));
  assign rebuild_start  = !rebuild_busy && (rebuild_pending_r != '0);

  always_comb begin
    rebuild_start_bank = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      rebuild_start_bank |= rebuild_lowest[bank] ? bank_t'(bank) : '0;
    end
  end

  ism_audit_scan #(
      .PAGES_PER_WORD(PAGES_PER_WORD)
  ) u_rebuild_scan (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (rebuild_start),
      .i_start_bank   (rebuild_start_bank),
      .i_single       (1'b1),
      .i_bank_awake   (i_bank_awake),
      .i_bump         (i_bump),
      .o_read         (rebuild_read),
      .o_read_bank    (rebuild_read_bank),
      .o_read_word    (rebuild_read_word),
      .i_read_grant   (bank_rebuild_grant[rebuild_read_bank]),
      .i_result_valid (rebuild_result),
      .i_result_mask  (rebuild_mask),
      .o_page_valid   (o_push_valid),
      .o_page         (o_push_page),
      .i_page_ready   (i_push_ready),
      .o_busy         (rebuild_busy),
      .o_bank         (rebuild_bank),
      .o_granted_words(rebuild_granted),
      .o_done         (rebuild_finished)
  );

  always_comb begin
    rebuild_pending_nxt = rebuild_pending_r | i_rebuild_start;
    o_rebuild_done = '0;
    if (rebuild_finished) begin
      o_rebuild_done[rebuild_bank] = 1'b1;
      rebuild_pending_nxt[rebuild_bank] = 1'b0;
    end
  end

  assign o_rebuilding = rebuild_pending_r;

  // Sweep scanner, every awake bank from bank 0
  ism_audit_scan #(
      .PAGES_PER_WORD(PAGES_PER_WORD)
  ) u_sweep_scan (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (sweep_scan_start),
      .i_start_bank   ('0),
      .i_single       (1'b0),
      .i_bank_awake   (i_bank_awake),
      .i_bump         (i_bump),
      .o_read         (sweep_read),
      .o_read_bank    (sweep_read_bank),
      .o_read_word    (sweep_read_word),
      .i_read_grant   (bank_sweep_grant[sweep_read_bank]),
      .i_result_valid (sweep_result),
      .i_result_mask  (sweep_mask),
      .o_page_valid   (o_sweep_free_valid),
      .o_page         (o_sweep_free_page),
      .i_page_ready   (i_sweep_free_ready),
      .o_busy         (sweep_scan_busy),
      .o_bank         (sweep_scan_bank),
      .o_granted_words(sweep_granted),
      .o_done         (sweep_finished)
  );

  // Frame starts and ends
  // A frame starts with the allocation of its first page and ends when the verdict of its head
  // page frees it. The head's page state gives the epoch, so both ends count against one epoch.
  assign frame_start = i_alloc_valid && !i_alloc_chained;
  assign frame_end   = free_update_r && free_update_head_r && !free_refused;

  // Live frames per epoch
  // The allocation arrives late from the write path, so it only selects between two sums that
  // are formed beside it.
  always_comb begin
    for (int epoch = 0; epoch < 2; epoch++) begin
      page_count_t kept;
      kept = live_r[epoch] - page_count_t'(frame_end && (free_epoch == 1'(epoch)));
      live_nxt[epoch] = (frame_start && (epoch_r == 1'(epoch))) ? kept + page_count_t'(1) : kept;
    end
  end

  // Wait for the old epoch's writers as well as its frames. A writer stores its frame's later
  // pages with the old epoch, so the scan must not start while one is active.
  assign old_epoch_clear = (live_r[!epoch_r] == '0) && !i_epoch_writer[!epoch_r];

  // Sweep: flip the epoch, wait for the old epoch's frames, drain their frees, then scan
  // Once the old epoch has no frame, a free of an old page can only be one already waiting at a
  // source, so the drain waits for those and for the checks in flight, not for later frees.
  always_comb begin
    sweep_state_nxt = sweep_state_r;
    epoch_nxt = epoch_r;
    sweep_wait_nxt = sweep_wait_r;
    settle_nxt = settle_r;
    o_free_drain = 1'b0;
    sweep_done_nxt = sweep_done_r;
    sweep_blocked_nxt = sweep_blocked_r;
    sweep_freed_nxt = sweep_freed_r;
    sweep_scan_start = 1'b0;
    sweep_end_done = 1'b0;
    sweep_end_blocked = 1'b0;

    unique case (sweep_state_r)
      SWEEP_IDLE: begin
        if (i_sweep_start) begin
          sweep_state_nxt = SWEEP_WAIT;
          epoch_nxt = !epoch_r;
          sweep_wait_nxt = '0;
          sweep_done_nxt = 1'b0;
          sweep_blocked_nxt = 1'b0;
          sweep_freed_nxt = '0;
        end
      end

      SWEEP_WAIT: begin
        if (old_epoch_clear) begin
          sweep_state_nxt = SWEEP_DRAIN;
          settle_nxt = '0;
          o_free_drain = 1'b1;
        end else if (sweep_wait_r >= i_sweep_timeout) begin
          sweep_state_nxt   = SWEEP_IDLE;
          sweep_blocked_nxt = 1'b1;
          sweep_end_blocked = 1'b1;
        end else begin
          sweep_wait_nxt = sweep_wait_r + 32'd1;
        end
      end

      SWEEP_DRAIN: begin
        if (i_free_busy) begin
          settle_nxt = '0;
        end else if (settle_r != SETTLE_W'(SETTLE_CYCLES)) begin
          settle_nxt = settle_r + SETTLE_W'(1);
        end else begin
          sweep_state_nxt  = SWEEP_SCAN;
          sweep_scan_start = 1'b1;
        end
      end

      SWEEP_SCAN: begin
        if (o_sweep_free_valid && i_sweep_free_ready && (sweep_freed_r != '1)) begin
          sweep_freed_nxt = sweep_freed_r + 16'd1;
        end
        if (sweep_finished) begin
          sweep_state_nxt = SWEEP_IDLE;
          sweep_done_nxt  = 1'b1;
          sweep_end_done  = 1'b1;
        end
      end

      default: begin
        sweep_state_nxt = SWEEP_IDLE;
      end
    endcase
  end

  assign o_sweep_busy = (sweep_state_r != SWEEP_IDLE);
  assign o_sweep_done = sweep_done_r;
  assign o_sweep_blocked = sweep_blocked_r;
  assign o_sweep_freed = sweep_freed_r;
  assign o_epoch = epoch_r;

  // Count pages marked allocated at the verdicts of allocations and frees
  always_comb begin
    marked_nxt = marked_r + page_count_t'(alloc_update_r && !alloc_refused) -
        page_count_t'(free_update_r && !free_refused);
  end

  // Report allocations from the cycle after they are taken, as the allocator counts them. A
  // refused allocation in flight with every page allocated would pass the page total, so the
  // reported count stops at the total.
  // The new allocation only selects between the counts with and without it, because it arrives
  // late from the write path.
  assign alloc_flight = 2'(alloc_read_r) + 2'(alloc_load_r) + 2'(alloc_update_r);
  assign alloc_flight_held = 2'(alloc_read_r) + 2'(alloc_load_r);
  assign allocated_sum = (PAGE_COUNT_W + 1)'(marked_nxt) + (PAGE_COUNT_W + 1)'(alloc_flight_held);
  assign allocated_sum_more = allocated_sum + (PAGE_COUNT_W + 1)'(1);
  assign allocated_held = (allocated_sum > (PAGE_COUNT_W + 1)'(NUM_PAGES)) ? page_count_t'(NUM_PAGES) :
      page_count_t'(allocated_sum);
  assign allocated_more = (allocated_sum_more > (PAGE_COUNT_W + 1)'(NUM_PAGES)) ?
      page_count_t'(NUM_PAGES) : page_count_t'(allocated_sum_more);
  assign allocated_nxt = i_alloc_valid ? allocated_more : allocated_held;

  // Audit: report a difference while it outlasts the hold, except while a list is rebuilt
  assign counts_differ = (i_free_count + marked_r + page_count_t'(alloc_flight) != page_count_t'(NUM_PAGES));

  always_comb begin
    hold_nxt = hold_r;
    mismatch_raise = 1'b0;
    if (!counts_differ || (rebuild_pending_r != '0)) begin
      hold_nxt = '0;
    end else if (hold_r != HOLD_W'(AUDIT_HOLD)) begin
      hold_nxt = hold_r + HOLD_W'(1);
    end else begin
      mismatch_raise = 1'b1;
    end
  end

  // Page faults
  always_comb begin
    double_allocs = BANK_SUM_W'(alloc_refused);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      double_allocs += BANK_SUM_W'(o_entry_refused[bank]);
    end
  end

  assign entry_refused_lowest = o_entry_refused & (~o_entry_refused + NUM_BANKS'(1));

  // Pick the first fault of the cycle, a double allocation before a double free
  always_comb begin
    fault_seen = 1'b1;
    fault_free = 1'b0;
    fault_page = '0;
    if (alloc_refused) begin
      fault_page = alloc_update_page_r;
    end else if (o_entry_refused != '0) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        fault_page |= entry_refused_lowest[bank] ? {bank_t'(bank), o_entry_index[bank]} : '0;
      end
    end else if (free_refused) begin
      fault_free = 1'b1;
      fault_page = free_update_page_r;
    end else begin
      fault_seen = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rebuild_pending_r <= '0;
      sweep_state_r <= SWEEP_IDLE;
      epoch_r <= 1'b0;
      sweep_wait_r <= '0;
      settle_r <= '0;
      sweep_done_r <= 1'b0;
      sweep_blocked_r <= 1'b0;
      sweep_freed_r <= '0;
      live_r <= '0;
      marked_r <= '0;
      allocated_r <= '0;
      hold_r <= '0;
      mismatch_r <= 1'b0;
    end else begin
      rebuild_pending_r <= rebuild_pending_nxt;
      sweep_state_r <= sweep_state_nxt;
      epoch_r <= epoch_nxt;
      sweep_wait_r <= sweep_wait_nxt;
      settle_r <= settle_nxt;
      sweep_done_r <= sweep_done_nxt;
      sweep_blocked_r <= sweep_blocked_nxt;
      sweep_freed_r <= sweep_freed_nxt;
      live_r <= live_nxt;
      marked_r <= marked_nxt;
      allocated_r <= allocated_nxt;
      hold_r <= hold_nxt;
      mismatch_r <= mismatch_raise;
    end
  end

  assign o_audit_mismatch  = mismatch_r;
  assign o_audit_allocated = allocated_r;

  // Register interrupt events, which keeps the count inputs off the output
  always_comb begin
    irq_event_nxt = '0;
    irq_event_nxt[IRQ_DOUBLE_ALLOC] = (double_allocs != '0);
    irq_event_nxt[IRQ_DOUBLE_FREE] = free_refused;
    irq_event_nxt[IRQ_AUDIT_MISMATCH] = mismatch_raise;
    irq_event_nxt[IRQ_SWEEP_DONE] = sweep_end_done;
    irq_event_nxt[IRQ_SWEEP_BLOCKED] = sweep_end_blocked;
    irq_event_nxt[IRQ_REBUILD_DONE] = rebuild_finished;
  end

  // Register the faults of the cycle for the register file
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_allocs_r <= '0;
      fault_free_r   <= 1'b0;
      fault_valid_r  <= 1'b0;
    end else begin
      fault_allocs_r <= double_allocs;
      fault_free_r   <= free_refused;
      fault_valid_r  <= fault_seen;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fault_seen) begin
      fault_is_free_r <= fault_free;
      fault_page_r    <= fault_page;
    end
  end

  assign o_fault_allocs  = fault_allocs_r;
  assign o_fault_free    = fault_free_r;
  assign o_fault_valid   = fault_valid_r;
  assign o_fault_is_free = fault_is_free_r;
  assign o_fault_page    = fault_page_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_event_r <= '0;
    end else begin
      irq_event_r <= irq_event_nxt;
    end
  end

  assign o_irq_event = irq_event_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_live_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      frame_end |-> live_r[free_epoch] != '0 || (frame_start && epoch_r == free_epoch))
  else $error("%m: frame end with no live frame of its epoch");

  a_allocated_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      allocated_r <= page_count_t'(NUM_PAGES))
  else $error("%m: more pages marked allocated than exist");

  a_marked_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      marked_r <= page_count_t'(NUM_PAGES))
  else $error("%m: more pages marked allocated at their verdicts than exist");

  a_alloc_verdict_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) alloc_refused |-> alloc_update_r)
  else $error("%m: allocation verdict out of step with its request");

  a_one_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(
      bank_free_done
  ) && $onehot0(
      bank_alloc_refused
  ))
  else $error("%m: more than one free or allocation verdict in a cycle");

  a_verdict_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      free_update_r == (bank_free_done != '0))
  else $error("%m: free verdict out of step with its request");

  a_push_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_push_valid && !i_push_ready |=> o_push_valid && $stable(
      o_push_page
  ))
  else $error("%m: rebuild push withdrawn before it was taken");

  a_sweep_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_sweep_free_valid && !i_sweep_free_ready |=> o_sweep_free_valid && $stable(
      o_sweep_free_page
  ))
  else $error("%m: sweep free withdrawn before it was taken");

  a_no_old_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      ((sweep_state_r == SWEEP_DRAIN) || (sweep_state_r == SWEEP_SCAN)) |-> !i_epoch_writer[!epoch_r])
  else $error("%m: writer of the swept epoch active after the wait");

  a_sweep_scan_in_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      sweep_scan_busy |-> sweep_state_r == SWEEP_SCAN)
  else $error("%m: sweep scanner runs outside the scan state");

  a_rebuild_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      rebuild_busy |-> i_bank_awake[rebuild_bank])
  else $error("%m: rebuild of a sleeping bank");
`endif

endmodule
