// Page allocator

module ism_alloc
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Power state
    input logic [NUM_BANKS-1:0] i_bank_awake,
    input logic [NUM_BANKS-1:0] i_bank_draining,
    input logic [NUM_BANKS-1:0] i_bank_drain_start,
    input logic [NUM_BANKS-1:0] i_bank_restart,

    // Allocation
    output logic   [NUM_BANKS-1:0]                    o_alloc_available,
    output logic                                      o_alloc_exhausted,
    output logic   [NUM_BANKS-1:0][CACHE_LEVEL_W-1:0] o_alloc_level,
    output index_t [NUM_BANKS-1:0]                    o_alloc_index,
    input  logic                                      i_alloc_valid,
    input  bank_t                                     i_alloc_bank,

    // Frees of walkers, reclaim and the sweep
    input  logic  [NUM_FREE_REQUESTERS-1:0] i_free_valid,
    input  page_t [NUM_FREE_REQUESTERS-1:0] i_free_page,
    input  logic  [NUM_FREE_REQUESTERS-1:0] i_free_head,
    output logic  [NUM_FREE_REQUESTERS-1:0] o_free_ready,

    // Audit checks of frees, three cycles from check to verdict
    output logic  o_check_valid,
    output page_t o_check_page,
    output logic  o_check_head,
    input  logic  i_verdict_valid,
    input  page_t i_verdict_page,
    input  logic  i_verdict_refused,
    input  logic  i_verdict_push,

    // Audit checks of pages entering a cache
    output logic   [NUM_BANKS-1:0] o_entry_valid,
    output index_t [NUM_BANKS-1:0] o_entry_index,
    input  logic   [NUM_BANKS-1:0] i_entry_ready,
    input  logic   [NUM_BANKS-1:0] i_entry_done,
    input  logic   [NUM_BANKS-1:0] i_entry_refused,
    input  index_t [NUM_BANKS-1:0] i_entry_index,

    // Free-list rebuild
    output logic  [NUM_BANKS-1:0] o_rebuild_start,
    output logic  [NUM_BANKS-1:0] o_rebuilding,
    input  logic  [NUM_BANKS-1:0] i_rebuild_done,
    input  logic                  i_rebuild_push_valid,
    input  page_t                 i_rebuild_push_page,
    output logic                  o_rebuild_push_ready,

    // Sweep: sources still holding a free from before the drain point
    input  logic i_free_drain,
    output logic o_free_busy,

    // Link list port per bank
    output logic   [NUM_BANKS-1:0] o_list_valid,
    output logic   [NUM_BANKS-1:0] o_list_write,
    output logic   [NUM_BANKS-1:0] o_list_null,
    output index_t [NUM_BANKS-1:0] o_list_index,
    output page_t  [NUM_BANKS-1:0] o_list_wdata,
    input  logic   [NUM_BANKS-1:0] i_list_ready,
    input  logic   [NUM_BANKS-1:0] i_list_rvalid,
    input  page_t  [NUM_BANKS-1:0] i_list_rdata,
    input  logic   [NUM_BANKS-1:0] i_list_uncorrectable,

    // Free page counts
    output logic [   NUM_BANKS-1:0][BANK_COUNT_W-1:0] o_bank_free_count,
    output logic [   NUM_BANKS-1:0][BANK_COUNT_W-1:0] o_bank_bump,
    output logic [PAGE_COUNT_W-1:0]                   o_free_count,
    output logic [PAGE_COUNT_W-1:0]                   o_checked_free_count,
    output logic [   NUM_BANKS-1:0]                   o_bank_busy
);

  localparam int BANK_SUM_W = $clog2(NUM_BANKS + 1);
  localparam int FREE_SLOT_DEPTH = 2;
  localparam int FREE_SLOT_COUNT_W = $clog2(FREE_SLOT_DEPTH + 1);
  localparam int TAKE_SUM_W = $clog2(NUM_FREE_REQUESTERS + 1);

  typedef logic [NUM_FREE_REQUESTERS-1:0] source_mask_t;
  typedef logic [BANK_COUNT_W-1:0] bank_count_t;
  typedef logic [FREE_SLOT_COUNT_W-1:0] free_slot_count_t;

  // Free input slots, two per source
  page_t            [NUM_FREE_REQUESTERS-1:0][FREE_SLOT_DEPTH-1:0] slot_page_r;
  logic             [NUM_FREE_REQUESTERS-1:0][FREE_SLOT_DEPTH-1:0] slot_head_r;
  logic             [NUM_FREE_REQUESTERS-1:0]                      slot_read_r;
  logic             [NUM_FREE_REQUESTERS-1:0]                      slot_read_nxt;
  logic             [NUM_FREE_REQUESTERS-1:0]                      slot_write_r;
  logic             [NUM_FREE_REQUESTERS-1:0]                      slot_write_nxt;
  free_slot_count_t [NUM_FREE_REQUESTERS-1:0]                      slot_count_r;
  free_slot_count_t [NUM_FREE_REQUESTERS-1:0]                      slot_count_nxt;
  source_mask_t                                                    slot_valid;
  page_t            [NUM_FREE_REQUESTERS-1:0]                      slot_page;
  source_mask_t                                                    take;
  logic             [         TAKE_SUM_W-1:0]                      take_sum;
  logic             [         TAKE_SUM_W-1:0]                      take_sum_r;

  // Free source arbitration
  source_mask_t                                                    priority_mask_r;
  source_mask_t                                                    priority_mask_nxt;
  source_mask_t                                                    source_room;
  source_mask_t                                                    request;
  source_mask_t                                                    request_high;
  source_mask_t                                                    request_pick;
  source_mask_t                                                    grant;
  page_t                                                           grant_page;
  logic                                                            grant_head;
  logic                                                            free_take;
  free_slot_count_t [NUM_FREE_REQUESTERS-1:0]                      drain_count_r;
  free_slot_count_t [NUM_FREE_REQUESTERS-1:0]                      drain_count_nxt;
  source_mask_t                                                    drain_wait_r;
  source_mask_t                                                    drain_wait_nxt;

  // Bank signals
  logic             [          NUM_BANKS-1:0]                      bank_pop;
  logic             [          NUM_BANKS-1:0]                      bank_free_room;
  logic             [          NUM_BANKS-1:0]                      bank_free_taken;
  logic             [          NUM_BANKS-1:0]                      bank_verdict;
  logic             [          NUM_BANKS-1:0]                      bank_free_dropped;
  logic             [          NUM_BANKS-1:0]                      bank_entry_refused;
  logic             [          NUM_BANKS-1:0]                      bank_rebuild_push;
  logic             [          NUM_BANKS-1:0]                      bank_rebuild_ready;
  bank_count_t      [          NUM_BANKS-1:0]                      bank_lost;
  logic             [          NUM_BANKS-1:0]                      bank_lost_pending;
  logic             [          NUM_BANKS-1:0]                      bank_lost_ack_r;
  logic             [          NUM_BANKS-1:0]                      bank_lost_ack_nxt;
  logic             [          NUM_BANKS-1:0]                      bank_cut;
  logic             [          NUM_BANKS-1:0]                      bank_holds_free;
  bank_count_t                                                     lost_pick;

  // Totals
  logic             [       PAGE_COUNT_W-1:0]                      free_count_r;
  logic             [       PAGE_COUNT_W-1:0]                      free_count_nxt;
  logic             [       PAGE_COUNT_W-1:0]                      checked_count_r;
  logic             [       PAGE_COUNT_W-1:0]                      checked_count_nxt;
  logic             [         BANK_SUM_W-1:0]                      dropped_sum;
  logic             [         BANK_SUM_W-1:0]                      entry_refused_sum;
  logic                                                            verdict_refused;
  logic                                                            verdict_kept;
  logic                                                            rebuild_take;
  logic             [           BANK_SUM_W:0]                      uncount_r;
  logic             [           BANK_SUM_W:0]                      uncount_nxt;
  logic             [         BANK_SUM_W-1:0]                      unchecked_r;
  logic             [         BANK_SUM_W-1:0]                      unchecked_nxt;

  // Take a free into its source's slot whenever the slot has room, so the ready comes from the
  // slot count alone
  always_comb begin
    for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
      o_free_ready[source] = (slot_count_r[source] != free_slot_count_t'(FREE_SLOT_DEPTH));
      slot_valid[source] = (slot_count_r[source] != '0);
      slot_page[source] = slot_page_r[source][slot_read_r[source]];
    end
  end

  assign take = i_free_valid & o_free_ready;

  always_comb begin
    take_sum = '0;
    for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
      take_sum += TAKE_SUM_W'(take[source]);
    end
  end

  always_comb begin
    for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
      slot_write_nxt[source] = slot_write_r[source] ^ take[source];
      slot_read_nxt[source] = slot_read_r[source] ^ grant[source];
      slot_count_nxt[source] = slot_count_r[source] + free_slot_count_t'(take[source]) -
          free_slot_count_t'(grant[source]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
      if (take[source]) begin
        slot_page_r[source][slot_write_r[source]] <= i_free_page[source];
        slot_head_r[source][slot_write_r[source]] <= i_free_head[source];
      end
    end
  end

  // Decode the bank of every slot's page ahead of the grant
  logic [NUM_BANKS-1:0][NUM_FREE_REQUESTERS-1:0] source_bank;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
        source_bank[bank][source] = (page_bank(slot_page[source]) == bank_t'(bank));
      end
    end
  end

  // Grant a free only when its bank keeps a push slot for it
  always_comb begin
    for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
      source_room[source] = bank_free_room[page_bank(slot_page[source])];
    end
  end

  // Round robin: lowest requester above the last grant, else the lowest
  assign request = slot_valid & source_room;
  assign request_high = request & priority_mask_r;
  assign request_pick = (request_high != '0) ? request_high : request;
  assign grant = request_pick & (~request_pick + source_mask_t'(1));
  assign free_take = (grant != '0);

  always_comb begin
    grant_page = '0;
    grant_head = 1'b0;
    for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
      grant_page |= grant[source] ? slot_page[source] : '0;
      grant_head |= grant[source] && slot_head_r[source][slot_read_r[source]];
    end
  end

  always_comb begin
    priority_mask_nxt = priority_mask_r;
    if (free_take) begin
      priority_mask_nxt = ~((grant << 1) - source_mask_t'(1));
    end
  end

  assign o_check_valid = free_take;
  assign o_check_page  = grant_page;
  assign o_check_head  = grant_head;

  // At the drain point, count each source's frees in its slots and mark a free waiting at its
  // input. The source stays busy until the grants have taken the counted frees and the marked
  // one, which the count takes on when the slot does.
  always_comb begin
    for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
      drain_count_nxt[source] = drain_count_r[source] -
          free_slot_count_t'(grant[source] && (drain_count_r[source] != '0)) +
          free_slot_count_t'(drain_wait_r[source] && take[source]);
      drain_wait_nxt[source] = drain_wait_r[source] && i_free_valid[source] && !take[source];
      if (i_free_drain) begin
        drain_count_nxt[source] = slot_count_nxt[source];
        drain_wait_nxt[source]  = i_free_valid[source] && !take[source];
      end
    end
  end

  always_comb begin
    o_free_busy = (drain_wait_r != '0);
    for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
      o_free_busy |= (drain_count_r[source] != '0);
    end
  end

  // Per-bank strobes
  assign verdict_refused = i_verdict_valid && i_verdict_refused;
  assign verdict_kept = i_verdict_valid && !i_verdict_refused;
  assign o_rebuild_push_ready = bank_rebuild_ready[page_bank(i_rebuild_push_page)];
  assign rebuild_take = i_rebuild_push_valid && o_rebuild_push_ready;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_pop[bank] = i_alloc_valid && (i_alloc_bank == bank_t'(bank));
      bank_free_taken[bank] = (grant & source_bank[bank]) != '0;
      bank_verdict[bank] = i_verdict_valid && (page_bank(i_verdict_page) == bank_t'(bank));
      bank_rebuild_push[bank] = i_rebuild_push_valid &&
          (page_bank(i_rebuild_push_page) == bank_t'(bank));
      bank_lost_pending[bank] = (bank_lost[bank] != '0);
    end
  end

  // Retire lost pages of one bank per cycle, lowest bank first
  // The pick is registered to keep it off the count adders. A bank picked again after its
  // retirement gives up whatever it holds by then, which may be nothing.
  assign bank_lost_ack_nxt = bank_lost_pending & (~bank_lost_pending + NUM_BANKS'(1));

  always_comb begin
    lost_pick = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      lost_pick |= bank_lost_ack_r[bank] ? bank_lost[bank] : '0;
    end
  end

  // Take a restart only for a bank that is shut down
  logic [NUM_BANKS-1:0] bank_restart;

  assign bank_restart = i_bank_restart & ~i_bank_awake;

  // Banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    ism_alloc_bank #(
        .BANK(bank)
    ) u_bank (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_awake             (i_bank_awake[bank]),
        .i_draining          (i_bank_draining[bank]),
        .i_drain_start       (i_bank_drain_start[bank]),
        .i_restart           (bank_restart[bank]),
        .o_available         (o_alloc_available[bank]),
        .o_level             (o_alloc_level[bank]),
        .o_index             (o_alloc_index[bank]),
        .i_pop               (bank_pop[bank]),
        .i_free_taken        (bank_free_taken[bank]),
        .o_free_room         (bank_free_room[bank]),
        .i_verdict_valid     (bank_verdict[bank]),
        .i_verdict_index     (page_index(i_verdict_page)),
        .i_verdict_refused   (i_verdict_refused),
        .i_verdict_push      (i_verdict_push),
        .o_free_dropped      (bank_free_dropped[bank]),
        .o_entry_valid       (o_entry_valid[bank]),
        .o_entry_index       (o_entry_index[bank]),
        .i_entry_ready       (i_entry_ready[bank]),
        .i_entry_done        (i_entry_done[bank]),
        .i_entry_refused     (i_entry_refused[bank]),
        .i_entry_index       (i_entry_index[bank]),
        .o_entry_refused     (bank_entry_refused[bank]),
        .o_rebuilding        (o_rebuilding[bank]),
        .i_rebuild_done      (i_rebuild_done[bank]),
        .i_rebuild_push_valid(bank_rebuild_push[bank]),
        .i_rebuild_push_index(page_index(i_rebuild_push_page)),
        .o_rebuild_push_ready(bank_rebuild_ready[bank]),
        .o_list_valid        (o_list_valid[bank]),
        .o_list_write        (o_list_write[bank]),
        .o_list_null         (o_list_null[bank]),
        .o_list_index        (o_list_index[bank]),
        .o_list_wdata        (o_list_wdata[bank]),
        .i_list_ready        (i_list_ready[bank]),
        .i_list_rvalid       (i_list_rvalid[bank]),
        .i_list_rdata        (i_list_rdata[bank]),
        .i_list_uncorrectable(i_list_uncorrectable[bank]),
        .o_free_count        (o_bank_free_count[bank]),
        .o_holds_free        (bank_holds_free[bank]),
        .o_lost_count        (bank_lost[bank]),
        .i_lost_ack          (bank_lost_ack_r[bank]),
        .o_bump              (o_bank_bump[bank]),
        .o_cut               (bank_cut[bank]),
        .o_busy              (o_bank_busy[bank])
    );
  end

  assign o_rebuild_start = bank_cut;

  // Report an allocation set with no free page in any bank, as against caches that are only
  // briefly empty. A bank under rebuild gives no page, so its free pages do not count.
  assign o_alloc_exhausted = (bank_holds_free & i_bank_awake & ~i_bank_draining & ~o_rebuilding) ==
      '0;

  // Total free pages, counted at the take; the audit's count waits for the verdict
  always_comb begin
    dropped_sum = '0;
    entry_refused_sum = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      dropped_sum += BANK_SUM_W'(bank_free_dropped[bank]);
      entry_refused_sum += BANK_SUM_W'(bank_entry_refused[bank]);
    end
  end

  // Apply refusals and drops one cycle late, which keeps the verdict decode off the count adders;
  // the bank counts take them at once
  assign unchecked_nxt = dropped_sum + entry_refused_sum;
  assign uncount_nxt   = (BANK_SUM_W + 1)'(unchecked_nxt) + (BANK_SUM_W + 1)'(verdict_refused);

  // Add the frees that the slots took in the cycle before, so that no free request reaches the
  // count adders; the banks count a free at its grant
  // Select both totals with the allocation last, as it arrives late from the write pipeline.
  logic [PAGE_COUNT_W-1:0] free_count_kept;
  logic [PAGE_COUNT_W-1:0] checked_count_kept;

  assign free_count_kept = free_count_r - PAGE_COUNT_W'(lost_pick) - PAGE_COUNT_W'(uncount_r) +
      PAGE_COUNT_W'(rebuild_take) + PAGE_COUNT_W'(take_sum_r);
  assign checked_count_kept = checked_count_r + PAGE_COUNT_W'(verdict_kept) -
      PAGE_COUNT_W'(lost_pick) - PAGE_COUNT_W'(unchecked_r) + PAGE_COUNT_W'(rebuild_take);

  always_comb begin
    free_count_nxt = free_count_kept;
    checked_count_nxt = checked_count_kept;
    if (i_alloc_valid) begin
      free_count_nxt = free_count_kept - PAGE_COUNT_W'(1);
      checked_count_nxt = checked_count_kept - PAGE_COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priority_mask_r <= '0;
      drain_count_r <= '0;
      drain_wait_r <= '0;
      slot_read_r <= '0;
      slot_write_r <= '0;
      slot_count_r <= '0;
      uncount_r <= '0;
      unchecked_r <= '0;
      take_sum_r <= '0;
      bank_lost_ack_r <= '0;
      free_count_r <= PAGE_COUNT_W'(NUM_PAGES);
      checked_count_r <= PAGE_COUNT_W'(NUM_PAGES);
    end else begin
      priority_mask_r <= priority_mask_nxt;
      drain_count_r <= drain_count_nxt;
      drain_wait_r <= drain_wait_nxt;
      slot_read_r <= slot_read_nxt;
      slot_write_r <= slot_write_nxt;
      slot_count_r <= slot_count_nxt;
      uncount_r <= uncount_nxt;
      unchecked_r <= unchecked_nxt;
      take_sum_r <= take_sum;
      bank_lost_ack_r <= bank_lost_ack_nxt;
      free_count_r <= free_count_nxt;
      checked_count_r <= checked_count_nxt;
    end
  end

  // Show the frees taken at the last edge at once, as the count at an edge includes every free
  // taken at earlier edges
  assign o_free_count = free_count_r + PAGE_COUNT_W'(take_sum_r);
  assign o_checked_free_count = checked_count_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  logic [PAGE_COUNT_W-1:0] bank_count_sum;

  always_comb begin
    bank_count_sum = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_count_sum += PAGE_COUNT_W'(o_bank_free_count[bank]);
    end
  end

  logic [PAGE_COUNT_W-1:0] slot_sum;

  always_comb begin
    slot_sum = '0;
    for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
      slot_sum += PAGE_COUNT_W'(slot_count_r[source]);
    end
  end

  a_one_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(grant))
  else $error("%m: more than one free granted in a cycle");

  a_grant_from_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) (grant & ~slot_valid) == '0)
  else $error("%m: free granted from an empty slot");

  a_ready_from_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      ((take & ~i_free_valid) == '0) && ((take & ~o_free_ready) == '0))
  else $error("%m: free taken without a request or slot room");

  for (genvar source = 0; source < NUM_FREE_REQUESTERS; source++) begin : g_slot_checks
    a_slot_no_overrun :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        take[source] |-> slot_count_r[source] != free_slot_count_t'(FREE_SLOT_DEPTH))
    else $error("%m: free slot of source %0d overrun", source);

    a_slot_pointers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        slot_count_r[source] <= free_slot_count_t'(FREE_SLOT_DEPTH) &&
        (slot_write_r[source] ^ slot_read_r[source]) == slot_count_r[source][0])
    else $error("%m: free slot pointers of source %0d disagree with the count", source);

    a_drain_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        drain_count_r[source] <= slot_count_r[source])
    else $error("%m: source %0d counted busy for more frees than its slots hold", source);
  end

  // Match every grant with the oldest free its source's slots took, so that none is lost or
  // granted twice
  page_t expected_page[NUM_FREE_REQUESTERS][$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !checks_on) begin
      for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
        expected_page[source].delete();
      end
    end else begin
      for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
        a_slot_count :
        assert (expected_page[source].size() == int'(slot_count_r[source]))
        else
          $error(
              "%m: source %0d slot count %0d against %0d frees held",
              source,
              slot_count_r[source],
              expected_page[source].size()
          );
        if (grant[source]) begin
          a_slot_order :
          assert (expected_page[source].size() != 0 && expected_page[source][0] == grant_page)
          else
            $error("%m: source %0d granted page 0x%0h out of its slot order", source, grant_page);
          if (expected_page[source].size() != 0) begin
            void'(expected_page[source].pop_front());
          end
        end
        if (take[source]) begin
          expected_page[source].push_back(i_free_page[source]);
        end
      end
    end
  end

  a_alloc_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_alloc_valid |-> i_bank_awake[i_alloc_bank] && !i_bank_draining[i_alloc_bank])
  else $error("%m: page allocated from bank %0d outside the allocation set", i_alloc_bank);

  a_alloc_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_alloc_valid |-> o_alloc_available[i_alloc_bank])
  else $error("%m: allocation from bank %0d, which has no page", i_alloc_bank);

  a_exhausted_no_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_alloc_valid |-> !o_alloc_exhausted)
  else $error("%m: page allocated from an allocation set reported without free pages");

  a_verdict_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_check_valid |-> ##3 i_verdict_valid && (i_verdict_page == $past(
      o_check_page, 3
  )))
  else $error("%m: free verdict not three cycles after its check");

  a_rebuild_push_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_rebuild_push_valid |-> o_rebuilding[page_bank(
      i_rebuild_push_page
  )])
  else $error("%m: rebuild push into a bank that is not rebuilt");

  a_total_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      free_count_r + PAGE_COUNT_W'(take_sum_r) - PAGE_COUNT_W'(uncount_r) ==
      bank_count_sum + slot_sum)
  else
    $error(
        "%m: total free count %0d differs from the bank and slot sum %0d",
        free_count_r,
        bank_count_sum + slot_sum
    );

  a_total_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      checked_count_r <= PAGE_COUNT_W'(NUM_PAGES))
  else $error("%m: checked free count above the page total");
`endif

endmodule
