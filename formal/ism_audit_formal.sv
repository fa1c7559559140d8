// Page audit proof harness

module ism_audit_formal
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Environment choices
    input logic   [   NUM_BANKS-1:0]                   i_bank_awake,
    input logic   [   NUM_BANKS-1:0][BANK_COUNT_W-1:0] i_bump,
    input logic                                        i_alloc_valid,
    input page_t                                       i_alloc_page,
    input logic                                        i_alloc_epoch,
    input logic                                        i_alloc_chained,
    input logic                                        i_free_valid,
    input page_t                                       i_free_page,
    input logic                                        i_free_head,
    input logic   [   NUM_BANKS-1:0]                   i_entry_valid,
    input index_t [   NUM_BANKS-1:0]                   i_entry_index,
    input logic   [PAGE_COUNT_W-1:0]                   i_free_count,
    input logic                                        i_free_busy,
    input logic                                        i_push_ready,
    input logic                                        i_sweep_free_ready,
    input logic   [            31:0]                   i_sweep_timeout
);

  localparam int VERDICT_LATENCY = 3;
  localparam int ENTRY_DEPTH = 4;
  localparam int ENTRY_COUNT_W = $clog2(ENTRY_DEPTH + 1);

  typedef logic [PAGE_COUNT_W-1:0] page_count_t;
  typedef logic [ENTRY_COUNT_W-1:0] entry_count_t;

  // Audit ports
  logic                        free_done;
  page_t                       free_page;
  logic                        free_refused;
  logic                        free_push;
  logic        [NUM_BANKS-1:0] entry_ready;
  logic        [NUM_BANKS-1:0] entry_done;
  logic        [NUM_BANKS-1:0] entry_refused;
  index_t      [NUM_BANKS-1:0] entry_index;
  logic                        free_drain;
  logic                        sweep_free_valid;
  page_t                       sweep_free_page;
  logic                        sweep_busy;
  logic                        sweep_done;
  logic                        sweep_blocked;
  logic        [         15:0] sweep_freed;
  logic                        epoch;
  logic        [NUM_BANKS-1:0] rebuilding;
  logic        [NUM_BANKS-1:0] rebuild_done;
  logic                        push_valid;
  page_t                       push_page;
  logic                        audit_mismatch;
  page_count_t                 audit_allocated;
  ism_csr_pkg::event_count_t   fault_allocs;
  logic                        fault_free;
  logic                        fault_valid;
  logic                        fault_is_free;
  page_t                       fault_page;
  logic        [    IRQ_W-1:0] irq_event;

  ism_audit u_audit (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_bank_awake       (i_bank_awake),
      .i_bump             (i_bump),
      .i_alloc_valid      (i_alloc_valid),
      .i_alloc_page       (i_alloc_page),
      .i_alloc_epoch      (i_alloc_epoch),
      .i_alloc_chained    (i_alloc_chained),
      .i_free_valid       (i_free_valid),
      .i_free_page        (i_free_page),
      .i_free_head        (i_free_head),
      .o_free_done        (free_done),
      .o_free_page        (free_page),
      .o_free_refused     (free_refused),
      .o_free_push        (free_push),
      .i_entry_valid      (i_entry_valid),
      .i_entry_index      (i_entry_index),
      .o_entry_ready      (entry_ready),
      .o_entry_done       (entry_done),
      .o_entry_refused    (entry_refused),
      .o_entry_index      (entry_index),
      .i_free_count       (i_free_count),
      .i_free_busy        (i_free_busy),
      .o_free_drain       (free_drain),
      .i_sweep_start      (1'b0),
      .i_sweep_timeout    (i_sweep_timeout),
      .i_epoch_writer     ('0),
      .o_sweep_free_valid (sweep_free_valid),
      .o_sweep_free_page  (sweep_free_page),
      .i_sweep_free_ready (i_sweep_free_ready),
      .o_sweep_busy       (sweep_busy),
      .o_sweep_done       (sweep_done),
      .o_sweep_blocked    (sweep_blocked),
      .o_sweep_freed      (sweep_freed),
      .o_epoch            (epoch),
      .i_rebuild_start    ('0),
      .o_rebuilding       (rebuilding),
      .o_rebuild_done     (rebuild_done),
      .o_push_valid       (push_valid),
      .o_push_page        (push_page),
      .i_push_ready       (i_push_ready),
      .o_audit_mismatch   (audit_mismatch),
      .o_audit_allocated  (audit_allocated),
      .o_fault_allocs     (fault_allocs),
      .o_fault_free       (fault_free),
      .o_fault_valid      (fault_valid),
      .o_fault_is_free    (fault_is_free),
      .o_fault_page       (fault_page),
      .o_irq_event        (irq_event)
  );

  // Shadow page state, one bit per page, set by an allocation and cleared by a free
  logic [NUM_PAGES-1:0] allocated_r;
  logic                 alloc_refuse;
  logic                 free_refuse;
  logic [NUM_BANKS-1:0] entry_take;
  logic [NUM_BANKS-1:0] entry_refuse;

  assign alloc_refuse = allocated_r[i_alloc_page];
  assign free_refuse  = !allocated_r[i_free_page];

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      entry_take[bank]   = i_entry_valid[bank] && entry_ready[bank];
      entry_refuse[bank] = allocated_r[{bank_t'(bank), i_entry_index[bank]}];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocated_r <= '0;
    end else begin
      if (i_alloc_valid) begin
        allocated_r[i_alloc_page] <= 1'b1;
      end
      if (i_free_valid) begin
        allocated_r[i_free_page] <= 1'b0;
      end
    end
  end

  // Expected verdicts of allocations and frees, one stage a cycle
  logic  [VERDICT_LATENCY:1] alloc_valid_r;
  page_t [VERDICT_LATENCY:1] alloc_page_r;
  logic  [VERDICT_LATENCY:1] alloc_refuse_r;
  logic  [VERDICT_LATENCY:1] free_valid_r;
  page_t [VERDICT_LATENCY:1] free_page_r;
  logic  [VERDICT_LATENCY:1] free_refuse_r;

  always_ff @(posedge i_clk) begin
    alloc_page_r   <= {alloc_page_r[VERDICT_LATENCY-1:1], i_alloc_page};
    alloc_refuse_r <= {alloc_refuse_r[VERDICT_LATENCY-1:1], alloc_refuse};
    free_page_r    <= {free_page_r[VERDICT_LATENCY-1:1], i_free_page};
    free_refuse_r  <= {free_refuse_r[VERDICT_LATENCY-1:1], free_refuse};
    if (!i_rst_n) begin
      alloc_valid_r <= '0;
      free_valid_r  <= '0;
    end else begin
      alloc_valid_r <= {alloc_valid_r[VERDICT_LATENCY-1:1], i_alloc_valid};
      free_valid_r  <= {free_valid_r[VERDICT_LATENCY-1:1], i_free_valid};
    end
  end

  // Expected verdicts of cache entries, in order for each bank
  index_t       [NUM_BANKS-1:0][ENTRY_DEPTH-1:0] entry_index_r;
  logic         [NUM_BANKS-1:0][ENTRY_DEPTH-1:0] entry_refuse_r;
  entry_count_t [NUM_BANKS-1:0]                  entry_count_r;
  logic         [NUM_BANKS-1:0]                  entry_head_refuse;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      entry_head_refuse[bank] = entry_refuse_r[bank][0];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      automatic entry_count_t count = entry_count_r[bank];
      automatic index_t [ENTRY_DEPTH-1:0] indices = entry_index_r[bank];
      automatic logic [ENTRY_DEPTH-1:0] refuses = entry_refuse_r[bank];

      // Pop the answered entry, then append the new one
      if (entry_done[bank] && (count != '0)) begin
        for (int slot = 0; slot < ENTRY_DEPTH - 1; slot++) begin
          indices[slot] = indices[slot+1];
          refuses[slot] = refuses[slot+1];
        end
        count = count - entry_count_t'(1);
      end
      if (entry_take[bank] && (count != entry_count_t'(ENTRY_DEPTH))) begin
        indices[count[ENTRY_COUNT_W-2:0]] = i_entry_index[bank];
        refuses[count[ENTRY_COUNT_W-2:0]] = entry_refuse[bank];
        count = count + entry_count_t'(1);
      end
      entry_index_r[bank]  <= indices;
      entry_refuse_r[bank] <= refuses;
      entry_count_r[bank]  <= i_rst_n ? count : '0;
    end
  end

  // Pages in flight: a request on a page waits until the verdict of the last one is out
  function automatic logic page_busy(page_t page);
    logic busy;
    busy = 1'b0;
    for (int stage = 1; stage <= VERDICT_LATENCY; stage++) begin
      busy |= (alloc_valid_r[stage] && (alloc_page_r[stage] == page)) ||
          (free_valid_r[stage] && (free_page_r[stage] == page));
    end
    for (int slot = 0; slot < ENTRY_DEPTH; slot++) begin
      busy |= (entry_count_t'(slot) < entry_count_r[page_bank(page)]) &&
          (entry_index_r[page_bank(page)][slot] == page_index(page));
    end
    return busy;
  endfunction

  // Requests of a sleeping bank, and a bank that holds anything
  function automatic logic bank_used(int bank);
    logic used;
    used = (allocated_r[bank*PAGES_PER_BANK+:PAGES_PER_BANK] != '0) || (entry_count_r[bank] != '0);
    for (int stage = 1; stage <= VERDICT_LATENCY; stage++) begin
      used |= (alloc_valid_r[stage] && (page_bank(alloc_page_r[stage]) == bank_t'(bank))) ||
          (free_valid_r[stage] && (page_bank(free_page_r[stage]) == bank_t'(bank)));
    end
    return used;
  endfunction

  logic                 requests_apart;
  logic                 requests_awake;
  logic [NUM_BANKS-1:0] awake_r;
  logic                 sleep_empty;

  always_comb begin
    requests_apart = 1'b1;
    if (i_alloc_valid) begin
      requests_apart &= !page_busy(i_alloc_page);
      requests_apart &= !(i_free_valid && (i_free_page == i_alloc_page));
    end
    if (i_free_valid) begin
      requests_apart &= !page_busy(i_free_page);
    end
    requests_awake = 1'b1;
    requests_awake &= !i_alloc_valid || i_bank_awake[page_bank(i_alloc_page)];
    requests_awake &= !i_free_valid || i_bank_awake[page_bank(i_free_page)];
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (i_entry_valid[bank]) begin
        requests_apart &= !page_busy({bank_t'(bank), i_entry_index[bank]});
        requests_apart &= !(i_alloc_valid && (i_alloc_page == {bank_t'(bank), i_entry_index[bank]}));
        requests_apart &= !(i_free_valid && (i_free_page == {bank_t'(bank), i_entry_index[bank]}));
        requests_awake &= i_bank_awake[bank];
      end
    end
    sleep_empty = 1'b1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (awake_r[bank] && !i_bank_awake[bank]) begin
        sleep_empty &= !bank_used(bank);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    awake_r <= i_bank_awake;
  end

  // Model the fault counters and the allocated count
  logic [2:0] double_allocs;
  logic [2:0] double_allocs_r;
  logic       double_free_r;
  logic       double_alloc_irq_r;
  logic       double_free_irq_r;

  always_comb begin
    double_allocs = 3'(alloc_valid_r[VERDICT_LATENCY] && alloc_refuse_r[VERDICT_LATENCY]);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      double_allocs += 3'(entry_done[bank] && (entry_count_r[bank] != '0) && entry_head_refuse[bank]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      double_allocs_r    <= '0;
      double_free_r      <= 1'b0;
      double_alloc_irq_r <= 1'b0;
      double_free_irq_r  <= 1'b0;
    end else begin
      double_allocs_r    <= double_allocs;
      double_free_r      <= free_valid_r[VERDICT_LATENCY] && free_refuse_r[VERDICT_LATENCY];
      double_alloc_irq_r <= (double_allocs != '0);
      double_free_irq_r  <= free_valid_r[VERDICT_LATENCY] && free_refuse_r[VERDICT_LATENCY];
    end
  end

  // Allocated count: an allocation counts when taken, its refusal and a taken free at the verdict,
  // and the audit reports it no higher than the page total
  page_count_t allocated_count_r;
  page_count_t allocated_expected;

  assign allocated_expected = (allocated_count_r > page_count_t'(NUM_PAGES)) ? page_count_t'(NUM_PAGES) :
      allocated_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocated_count_r <= '0;
    end else begin
      allocated_count_r <= allocated_count_r + page_count_t'(i_alloc_valid) -
          page_count_t'(alloc_valid_r[VERDICT_LATENCY] && alloc_refuse_r[VERDICT_LATENCY]) -
          page_count_t'(free_valid_r[VERDICT_LATENCY] && !free_refuse_r[VERDICT_LATENCY]);
    end
  end

  // Checks
  logic free_verdict_ok;
  logic entry_verdict_ok;
  logic fault_counts_ok;
  logic irq_ok;
  logic allocated_ok;

  always_comb begin
    free_verdict_ok = (free_done == free_valid_r[VERDICT_LATENCY]);
    if (free_valid_r[VERDICT_LATENCY]) begin
      free_verdict_ok &= (free_page == free_page_r[VERDICT_LATENCY]) &&
          (free_refused == free_refuse_r[VERDICT_LATENCY]);
    end
    entry_verdict_ok = 1'b1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (entry_done[bank]) begin
        entry_verdict_ok &= (entry_count_r[bank] != '0) &&
            (entry_index[bank] == entry_index_r[bank][0]) &&
            (entry_refused[bank] == entry_head_refuse[bank]);
      end
    end
    fault_counts_ok = (3'(fault_allocs) == double_allocs_r) && (fault_free == double_free_r);
    irq_ok = (irq_event[IRQ_DOUBLE_ALLOC] == double_alloc_irq_r) &&
        (irq_event[IRQ_DOUBLE_FREE] == double_free_irq_r);
    allocated_ok = (audit_allocated == allocated_expected);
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

  // Assertions
`ifdef FORMAL
  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    if (checks_on) begin
      assume (requests_apart);
      assume (requests_awake);
      assume (sleep_empty);
    end
  end

  always_comb begin
    if (checks_on) begin
      c_double_alloc : cover (double_alloc_irq_r);
      c_double_free : cover (double_free_irq_r);
      c_entry_refused : cover (entry_done != '0 && entry_refused != '0);
      c_free_taken : cover (free_done && !free_refused);
    end
  end

  always_comb begin
    if (checks_on) begin
      a_audit_free_verdict : assert (free_verdict_ok);
      a_audit_entry_verdict : assert (entry_verdict_ok);
      a_audit_fault_counts : assert (fault_counts_ok);
      a_audit_fault_events : assert (irq_ok);
      a_audit_allocated : assert (allocated_ok);
    end
  end
`else
  // Same checks as concurrent assertions for the simulator
  a_audit_free_verdict_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) free_verdict_ok)
  else $error("%m: free verdict of page %0d differs from the page state", free_page);

  a_audit_entry_verdict_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) entry_verdict_ok)
  else $error("%m: cache entry verdict differs from the page state");

  a_audit_fault_counts_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) fault_counts_ok)
  else $error("%m: faults of the cycle %0d and %0d, expected %0d and %0d", fault_allocs, fault_free, double_allocs_r,
               double_free_r);

  a_audit_fault_events_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) irq_ok)
  else $error("%m: double allocation or double free event differs from the page state");

  a_audit_allocated_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) allocated_ok)
  else $error("%m: %0d pages marked allocated, expected %0d", audit_allocated, allocated_expected);
`endif

endmodule
