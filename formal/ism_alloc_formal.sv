// Allocator proof harness

module ism_alloc_formal
  import ism_pkg::*;
#(
    parameter bit DEEP_COVERS = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Environment choices
    input logic   [       NUM_BANKS-1:0] i_draining,
    input logic                          i_alloc_want,
    input bank_t                         i_alloc_bank,
    input logic   [NUM_FREE_REQUESTERS-1:0] i_free_want,
    input page_t  [NUM_FREE_REQUESTERS-1:0] i_free_page,
    input logic   [NUM_FREE_REQUESTERS-1:0] i_free_head,
    input logic                          i_free_drain,
    input logic   [       NUM_BANKS-1:0] i_entry_take,
    input logic   [       NUM_BANKS-1:0] i_entry_answer,
    input logic   [       NUM_BANKS-1:0] i_list_grant,
    input logic   [       NUM_BANKS-1:0] i_chain_want,
    input index_t [       NUM_BANKS-1:0] i_chain_index,
    input page_t  [       NUM_BANKS-1:0] i_chain_next
);

  typedef logic [PAGE_COUNT_W-1:0] page_count_t;
  typedef logic [BANK_COUNT_W-1:0] bank_count_t;

  // Allocator ports
  logic   [       NUM_BANKS-1:0]                    alloc_available;
  logic   [       NUM_BANKS-1:0][CACHE_LEVEL_W-1:0] alloc_level;
  index_t [       NUM_BANKS-1:0]                    alloc_index;
  logic                                             alloc_valid;
  logic   [NUM_FREE_REQUESTERS-1:0]                    free_valid;
  logic   [NUM_FREE_REQUESTERS-1:0]                    free_ready;
  logic   [       NUM_BANKS-1:0]                    list_valid;
  logic   [       NUM_BANKS-1:0]                    list_write;
  logic   [       NUM_BANKS-1:0]                    list_null;
  index_t [       NUM_BANKS-1:0]                    list_index;
  page_t  [       NUM_BANKS-1:0]                    list_wdata;
  logic   [       NUM_BANKS-1:0]                    list_ready;
  logic   [       NUM_BANKS-1:0]                    list_rvalid;
  page_t  [       NUM_BANKS-1:0]                    list_rdata;
  logic   [       NUM_BANKS-1:0][ BANK_COUNT_W-1:0] bank_free_count;
  page_count_t                                      free_count;
  page_count_t                                      checked_free_count;
  logic   [       NUM_BANKS-1:0]                    bank_busy;
  logic   [       NUM_BANKS-1:0][ BANK_COUNT_W-1:0] bank_bump;
  logic                                             check_valid;
  page_t                                            check_page;
  logic                                             check_head;
  logic   [       NUM_BANKS-1:0]                    entry_valid;
  index_t [       NUM_BANKS-1:0]                    entry_index;
  logic   [       NUM_BANKS-1:0]                    entry_ready;
  logic   [       NUM_BANKS-1:0]                    entry_done;
  index_t [       NUM_BANKS-1:0]                    entry_answer_index;
  logic   [       NUM_BANKS-1:0]                    rebuild_start;
  logic   [       NUM_BANKS-1:0]                    rebuilding;
  logic                                             rebuild_push_ready;
  logic                                             free_busy;

  // Shadow ownership, one bit per page
  logic   [       NUM_PAGES-1:0]                    live_r;
  logic   [       NUM_PAGES-1:0]                    live_nxt;
  page_t                                            pop_page;

  // Audit model: free verdicts after a fixed latency, cache entries answered in order per bank
  localparam int VERDICT_LATENCY = 3;
  localparam int AUDIT_DEPTH = 4;

  logic   [VERDICT_LATENCY-1:0]                  verdict_valid_r;
  page_t  [VERDICT_LATENCY-1:0]                  verdict_page_r;
  index_t [      NUM_BANKS-1:0][AUDIT_DEPTH-1:0] audit_index_r;
  logic   [      NUM_BANKS-1:0][            2:0] audit_count_r;
  logic   [      NUM_BANKS-1:0]                  entry_send;

  // Link memory model
  page_t  [       NUM_BANKS-1:0][PAGES_PER_BANK-1:0] link_r;
  logic   [       NUM_BANKS-1:0][LINK_READ_LATENCY-1:0] read_valid_r;
  page_t  [       NUM_BANKS-1:0][LINK_READ_LATENCY-1:0] read_data_r;
  logic   [       NUM_BANKS-1:0]                    list_accept;
  logic   [       NUM_BANKS-1:0]                    chain_write;

  // Drains as the power manager starts them: announced for one cycle, then shown as draining
  logic [NUM_BANKS-1:0] draining_r;
  logic [NUM_BANKS-1:0] drain_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r <= '0;
    end else begin
      draining_r <= i_draining;
    end
  end

  assign drain_start = i_draining & ~draining_r;

  ism_alloc u_alloc (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_bank_awake        ('1),
      .i_bank_draining     (draining_r),
      .i_bank_drain_start  (drain_start),
      .i_bank_restart      ('0),
      .o_alloc_available   (alloc_available),
      .o_alloc_level       (alloc_level),
      .o_alloc_index       (alloc_index),
      .i_alloc_valid       (alloc_valid),
      .i_alloc_bank        (i_alloc_bank),
      .i_free_valid        (free_valid),
      .i_free_page         (i_free_page),
      .i_free_head         (i_free_head),
      .o_free_ready        (free_ready),
      .o_check_valid       (check_valid),
      .o_check_page        (check_page),
      .o_check_head        (check_head),
      .i_verdict_valid     (verdict_valid_r[VERDICT_LATENCY-1]),
      .i_verdict_page      (verdict_page_r[VERDICT_LATENCY-1]),
      .i_verdict_refused   (1'b0),
      .i_verdict_push      (1'b0),
      .o_entry_valid       (entry_valid),
      .o_entry_index       (entry_index),
      .i_entry_ready       (entry_ready),
      .i_entry_done        (entry_done),
      .i_entry_refused     ('0),
      .i_entry_index       (entry_answer_index),
      .o_rebuild_start     (rebuild_start),
      .o_rebuilding        (rebuilding),
      .i_rebuild_done      ('0),
      .i_rebuild_push_valid(1'b0),
      .i_rebuild_push_page ('0),
      .o_rebuild_push_ready(rebuild_push_ready),
      .i_free_drain        (i_free_drain),
      .o_free_busy         (free_busy),
      .o_list_valid        (list_valid),
      .o_list_write        (list_write),
      .o_list_null         (list_null),
      .o_list_index        (list_index),
      .o_list_wdata        (list_wdata),
      .i_list_ready        (list_ready),
      .i_list_rvalid       (list_rvalid),
      .i_list_rdata        (list_rdata),
      .i_list_uncorrectable('0),
      .o_bank_free_count   (bank_free_count),
      .o_bank_bump         (bank_bump),
      .o_free_count        (free_count),
      .o_checked_free_count(checked_free_count),
      .o_bank_busy         (bank_busy)
  );

  // Pop only from a bank that offers a page
  assign alloc_valid = i_alloc_want && alloc_available[i_alloc_bank];
  assign pop_page = {i_alloc_bank, alloc_index[i_alloc_bank]};

  // Frees waiting in the allocator's input slots, oldest at the read pointer
  localparam int FREE_SLOT_DEPTH = 2;

  typedef logic [$clog2(FREE_SLOT_DEPTH + 1)-1:0] free_slot_count_t;

  page_t            [NUM_FREE_REQUESTERS-1:0][FREE_SLOT_DEPTH-1:0] free_slot_page;
  free_slot_count_t [NUM_FREE_REQUESTERS-1:0]                      free_slot_count;
  logic             [NUM_FREE_REQUESTERS-1:0][FREE_SLOT_DEPTH-1:0] free_slot_held;
  logic             [NUM_FREE_REQUESTERS-1:0]                      free_slot_shape_ok;
  logic             [          NUM_PAGES-1:0]                      slotted;
  page_count_t                                                     free_slot_sum;

  assign free_slot_page  = u_alloc.slot_page_r;
  assign free_slot_count = u_alloc.slot_count_r;

  always_comb begin
    free_slot_sum = '0;
    for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
      for (int entry = 0; entry < FREE_SLOT_DEPTH; entry++) begin
        free_slot_held[source][entry] = free_slot_count_t'(entry[0] ^ u_alloc.slot_read_r[source]) <
            free_slot_count[source];
      end
      free_slot_shape_ok[source] = (free_slot_count[source] <= free_slot_count_t'(FREE_SLOT_DEPTH)) &&
          ((u_alloc.slot_write_r[source] ^ u_alloc.slot_read_r[source]) ==
           free_slot_count[source][0]);
      free_slot_sum += page_count_t'(free_slot_count[source]);
    end
  end

  // Mark the pages that wait in a slot
  always_comb begin
    slotted = '0;
    for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
      for (int entry = 0; entry < FREE_SLOT_DEPTH; entry++) begin
        if (free_slot_held[source][entry]) begin
          slotted[free_slot_page[source][entry]] = 1'b1;
        end
      end
    end
  end

  // Check that every slotted page is live, not yet granted to its bank, and in one slot entry
  logic free_slots_ok;

  always_comb begin
    free_slots_ok = 1'b1;
    for (int first = 0; first < NUM_FREE_REQUESTERS * FREE_SLOT_DEPTH; first++) begin
      if (free_slot_held[first/FREE_SLOT_DEPTH][first%FREE_SLOT_DEPTH]) begin
        free_slots_ok &= live_r[free_slot_page[first/FREE_SLOT_DEPTH][first%FREE_SLOT_DEPTH]];
        for (int second = 0; second < first; second++) begin
          if (free_slot_held[second/FREE_SLOT_DEPTH][second%FREE_SLOT_DEPTH] &&
              free_slot_page[first/FREE_SLOT_DEPTH][first%FREE_SLOT_DEPTH] ==
              free_slot_page[second/FREE_SLOT_DEPTH][second%FREE_SLOT_DEPTH]) begin
            free_slots_ok = 1'b0;
          end
        end
      end
    end
  end

  // Free only live pages that no slot holds, each from one source at a time. A page stays live
  // until its slot hands it to the bank, so the banks see slotted pages as allocated.
  always_comb begin
    for (int source = 0; source < NUM_FREE_REQUESTERS; source++) begin
      free_valid[source] = i_free_want[source] && live_r[i_free_page[source]] &&
          !slotted[i_free_page[source]];
      for (int other = 0; other < source; other++) begin
        if (i_free_want[other] && i_free_page[other] == i_free_page[source]) begin
          free_valid[source] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    live_nxt = live_r;
    if (alloc_valid) begin
      live_nxt[pop_page] = 1'b1;
    end
    if (check_valid) begin
      live_nxt[check_page] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= live_nxt;
    end
  end

  // Answer every free three cycles after its check, never refused, as only live pages are freed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_valid_r <= '0;
    end else begin
      verdict_valid_r <= {verdict_valid_r[VERDICT_LATENCY-2:0], check_valid};
    end
    verdict_page_r <= {verdict_page_r[VERDICT_LATENCY-2:0], check_page};
  end

  // Take cache entries and answer them in order at will, never refused
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      entry_ready[bank] = i_entry_take[bank] && (audit_count_r[bank] < 3'(AUDIT_DEPTH));
      entry_send[bank] = entry_valid[bank] && entry_ready[bank];
      entry_done[bank] = i_entry_answer[bank] && (audit_count_r[bank] != '0);
      entry_answer_index[bank] = audit_index_r[bank][0];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!i_rst_n) begin
        audit_count_r[bank] <= '0;
      end else begin
        audit_count_r[bank] <= audit_count_r[bank] + 3'(entry_send[bank]) - 3'(entry_done[bank]);
      end
      if (entry_done[bank]) begin
        audit_index_r[bank] <= {audit_index_r[bank][0], audit_index_r[bank][AUDIT_DEPTH-1:1]};
        if (entry_send[bank]) begin
          audit_index_r[bank][audit_count_r[bank]-3'(1)] <= entry_index[bank];
        end
      end else if (entry_send[bank]) begin
        audit_index_r[bank][audit_count_r[bank][1:0]] <= entry_index[bank];
      end
    end
  end

  // Grant list accesses in any pattern, answer reads after the link latency
  assign list_ready  = list_valid & i_list_grant;
  assign list_accept = list_valid & list_ready;

  // Write the links of live pages at will, as the chain writer does
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      chain_write[bank] = i_chain_want[bank] && !list_accept[bank] &&
          live_r[{bank_t'(bank), i_chain_index[bank]}];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (list_accept[bank] && list_write[bank]) begin
        link_r[bank][list_index[bank]] <= list_null[bank] ? LINK_NULL : list_wdata[bank];
      end else if (chain_write[bank]) begin
        link_r[bank][i_chain_index[bank]] <= i_chain_next[bank];
      end
      read_data_r[bank] <= {read_data_r[bank][LINK_READ_LATENCY-2:0], link_r[bank][list_index[bank]]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        read_valid_r[bank] <= {read_valid_r[bank][LINK_READ_LATENCY-2:0],
                               list_accept[bank] && !list_write[bank]};
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      list_rvalid[bank] = read_valid_r[bank][LINK_READ_LATENCY-1];
      list_rdata[bank]  = read_data_r[bank][LINK_READ_LATENCY-1];
    end
  end

  // Free-page holders inside each bank, read through the hierarchy
  localparam int CACHE_PTR_W = $clog2(FREE_CACHE_DEPTH);
  localparam int PUSH_DEPTH = 4;
  localparam int PUSH_PTR_W = $clog2(PUSH_DEPTH);
  localparam int ENTRY_DEPTH = 4;
  localparam int ENTRY_PTR_W = $clog2(ENTRY_DEPTH);
  localparam int NUM_LISTS = 2;
  localparam int HOLDER_W = 6;
  localparam bit LISTS_USED = FREE_CACHE_DEPTH < PAGES_PER_BANK;

  typedef logic [HOLDER_W-1:0] holder_count_t;
  typedef logic [CACHE_PTR_W-1:0] cache_ptr_t;
  typedef logic [PUSH_PTR_W-1:0] push_ptr_t;
  typedef logic [ENTRY_PTR_W-1:0] entry_ptr_t;

  function automatic cache_ptr_t cache_distance(cache_ptr_t from, cache_ptr_t to);
    return to - from;
  endfunction

  function automatic push_ptr_t push_distance(push_ptr_t from, push_ptr_t to);
    return to - from;
  endfunction

  function automatic entry_ptr_t entry_distance(entry_ptr_t from, entry_ptr_t to);
    return to - from;
  endfunction

  logic          [NUM_BANKS-1:0]                     bank_shape_ok;
  logic          [NUM_BANKS-1:0]                     read_aligned;
  bank_count_t   [NUM_BANKS-1:0]                     bank_live;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_owner
    logic        [  FREE_CACHE_DEPTH-1:0][INDEX_W-1:0] cache;
    logic        [       CACHE_PTR_W-1:0]              cache_head;
    logic        [       CACHE_PTR_W-1:0]              cache_tail;
    logic        [     CACHE_LEVEL_W-1:0]              level;
    logic        [                   1:0]              reserved;
    bank_count_t                                       bump;
    index_t      [         NUM_LISTS-1:0]              list_head;
    bank_count_t [         NUM_LISTS-1:0]              list_count;
    logic        [         NUM_LISTS-1:0]              list_pending;
    logic        [ LINK_READ_LATENCY-1:0]              pipe_valid;
    logic        [ LINK_READ_LATENCY-1:0]              pipe_list;
    index_t      [        PUSH_DEPTH-1:0]              push_fifo;
    logic        [        PUSH_PTR_W-1:0]              push_read;
    logic        [        PUSH_PTR_W-1:0]              push_write;
    logic        [                   2:0]              push_count;
    bank_count_t                                       lost;
    logic        [                   2:0]              pending;
    index_t      [       ENTRY_DEPTH-1:0]              entry_fifo;
    entry_ptr_t                                        entry_read;
    entry_ptr_t                                        entry_write;
    logic        [                   2:0]              entry_count;
    logic        [                   2:0]              entry_flight;
    logic        [                   2:0]              entry_drop;
    logic        [ LINK_READ_LATENCY-1:0]              pipe_drop;

    assign cache        = u_alloc.g_bank[bank].u_bank.cache_r;
    assign cache_head   = u_alloc.g_bank[bank].u_bank.cache_head_r;
    assign cache_tail   = u_alloc.g_bank[bank].u_bank.cache_tail_r;
    assign level        = u_alloc.g_bank[bank].u_bank.level_r;
    assign reserved     = u_alloc.g_bank[bank].u_bank.reserved_r;
    assign bump         = u_alloc.g_bank[bank].u_bank.bump_r;
    assign list_head    = u_alloc.g_bank[bank].u_bank.list_head_r;
    assign list_count   = u_alloc.g_bank[bank].u_bank.list_count_r;
    assign list_pending = u_alloc.g_bank[bank].u_bank.list_pending_r;
    assign pipe_valid   = u_alloc.g_bank[bank].u_bank.pop_pipe_valid_r;
    assign pipe_list    = u_alloc.g_bank[bank].u_bank.pop_pipe_list_r;
    assign push_fifo    = u_alloc.g_bank[bank].u_bank.push_fifo_r;
    assign push_read    = u_alloc.g_bank[bank].u_bank.push_read_r;
    assign push_write   = u_alloc.g_bank[bank].u_bank.push_write_r;
    assign push_count   = u_alloc.g_bank[bank].u_bank.push_count_r;
    assign lost         = u_alloc.g_bank[bank].u_bank.lost_r;
    assign pending      = u_alloc.g_bank[bank].u_bank.pending_r;
    assign entry_fifo   = u_alloc.g_bank[bank].u_bank.entry_fifo_r;
    assign entry_read   = u_alloc.g_bank[bank].u_bank.entry_read_r;
    assign entry_write  = u_alloc.g_bank[bank].u_bank.entry_write_r;
    assign entry_count  = u_alloc.g_bank[bank].u_bank.entry_count_r;
    assign entry_flight = u_alloc.g_bank[bank].u_bank.entry_flight_r;
    assign entry_drop   = u_alloc.g_bank[bank].u_bank.entry_drop_r;
    assign pipe_drop    = u_alloc.g_bank[bank].u_bank.pop_pipe_drop_r;

    // Mirror each list as an array, head first, moved by the bank's own list decisions
    index_t [NUM_LISTS-1:0][PAGES_PER_BANK-1:0] ghost_r;
    logic                                       push_accept;
    logic                                       push_list;
    logic                                       pop_accept;
    logic                                       pop_list;

    assign push_accept = u_alloc.g_bank[bank].u_bank.push_accept;
    assign push_list   = u_alloc.g_bank[bank].u_bank.push_list;
    assign pop_accept  = u_alloc.g_bank[bank].u_bank.pop_accept;
    assign pop_list    = u_alloc.g_bank[bank].u_bank.pop_list;

    always_ff @(posedge i_clk) begin
      for (int list = 0; list < NUM_LISTS; list++) begin
        if (push_accept && push_list == list[0]) begin
          ghost_r[list] <= {ghost_r[list][PAGES_PER_BANK-2:0], list_index[bank]};
        end else if (pop_accept && pop_list == list[0]) begin
          ghost_r[list] <= {ghost_r[list][0], ghost_r[list][PAGES_PER_BANK-1:1]};
        end
      end
    end

    // Check that the links join the mirror entries in order
    logic links_ok;

    always_comb begin
      links_ok = 1'b1;
      for (int list = 0; list < NUM_LISTS; list++) begin
        if (list_count[list] != '0) begin
          links_ok &= ghost_r[list][0] == (list_pending[list] ?
              page_index(link_r[bank][list_head[list]]) : list_head[list]);
        end
        for (int step = 1; step < PAGES_PER_BANK; step++) begin
          if (bank_count_t'(step) < list_count[list]) begin
            links_ok &= ghost_r[list][step] == page_index(link_r[bank][ghost_r[list][step-1]]);
          end
        end
      end
    end

    // List every place a free index can sit in the bank
    // The push FIFO and list places are left out where the lists are never used, as a_lists_idle
    // proves them empty there and they only slow the induction.
    localparam int PUSH_SLOTS = LISTS_USED ? PUSH_DEPTH : 0;
    localparam int CHAIN_SLOTS = LISTS_USED ? PAGES_PER_BANK : 0;
    localparam int CACHE_BASE = PAGES_PER_BANK;
    localparam int PUSH_BASE = CACHE_BASE + FREE_CACHE_DEPTH;
    localparam int PENDING_BASE = PUSH_BASE + PUSH_SLOTS;
    localparam int CHAIN_BASE = PENDING_BASE + (LISTS_USED ? NUM_LISTS : 0);
    localparam int VERDICT_BASE = CHAIN_BASE + NUM_LISTS * CHAIN_SLOTS;
    localparam int ENTRY_BASE = VERDICT_BASE + VERDICT_LATENCY;
    localparam int AUDIT_BASE = ENTRY_BASE + ENTRY_DEPTH;
    localparam int NUM_SLOTS = AUDIT_BASE + AUDIT_DEPTH;

    logic   [NUM_SLOTS-1:0] slot_valid;
    index_t [NUM_SLOTS-1:0] slot_index;

    always_comb begin
      for (int index = 0; index < PAGES_PER_BANK; index++) begin
        slot_valid[index] = bump <= bank_count_t'(index);
        slot_index[index] = index_t'(index);
      end
      for (int slot = 0; slot < FREE_CACHE_DEPTH; slot++) begin
        slot_valid[CACHE_BASE+slot] =
            CACHE_LEVEL_W'(cache_distance(cache_head, cache_ptr_t'(slot))) < level;
        slot_index[CACHE_BASE+slot] = cache[slot];
      end
      for (int slot = 0; slot < PUSH_SLOTS; slot++) begin
        slot_valid[PUSH_BASE+slot] = 3'(push_distance(push_read, push_ptr_t'(slot))) < push_count;
        slot_index[PUSH_BASE+slot] = push_fifo[slot];
      end
      for (int list = 0; list < (LISTS_USED ? NUM_LISTS : 0); list++) begin
        slot_valid[PENDING_BASE+list] = list_pending[list];
        slot_index[PENDING_BASE+list] = list_head[list];
        for (int step = 0; step < CHAIN_SLOTS; step++) begin
          slot_valid[CHAIN_BASE+list*PAGES_PER_BANK+step] = bank_count_t'(step) < list_count[list];
          slot_index[CHAIN_BASE+list*PAGES_PER_BANK+step] = ghost_r[list][step];
        end
      end
      for (int stage = 0; stage < VERDICT_LATENCY; stage++) begin
        slot_valid[VERDICT_BASE+stage] = verdict_valid_r[stage] &&
            page_bank(verdict_page_r[stage]) == bank_t'(bank);
        slot_index[VERDICT_BASE+stage] = page_index(verdict_page_r[stage]);
      end
      for (int slot = 0; slot < ENTRY_DEPTH; slot++) begin
        slot_valid[ENTRY_BASE+slot] =
            3'(entry_distance(entry_read, entry_ptr_t'(slot))) < entry_count;
        slot_index[ENTRY_BASE+slot] = entry_fifo[slot];
      end
      for (int slot = 0; slot < AUDIT_DEPTH; slot++) begin
        slot_valid[AUDIT_BASE+slot] = 3'(slot) < audit_count_r[bank];
        slot_index[AUDIT_BASE+slot] = audit_index_r[bank][slot];
      end
    end

    // Every index is live or in exactly one place, never both
    logic distinct;
    logic free_not_live;
    logic all_held;

    always_comb begin
      distinct = 1'b1;
      for (int first = PAGES_PER_BANK; first < NUM_SLOTS; first++) begin
        for (int second = 0; second < first; second++) begin
          if (slot_valid[first] && slot_valid[second] && slot_index[first] == slot_index[second]) begin
            distinct = 1'b0;
          end
        end
      end
    end

    always_comb begin
      free_not_live = 1'b1;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_valid[slot] && live_r[{bank_t'(bank), slot_index[slot]}]) begin
          free_not_live = 1'b0;
        end
      end
    end

    always_comb begin
      all_held = 1'b1;
      for (int index = 0; index < PAGES_PER_BANK; index++) begin
        logic found;
        found = live_r[bank*PAGES_PER_BANK+index];
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          found |= slot_valid[slot] && slot_index[slot] == index_t'(index);
        end
        all_held &= found;
      end
    end

    // Show the lists and their pipelines empty
    logic lists_idle;

    assign lists_idle = (list_count == '0) && (list_pending == '0) && (pipe_valid == '0) &&
        (push_count == '0) && (reserved == '0);

    // Count the live pages of the bank
    bank_count_t live;

    always_comb begin
      live = '0;
      for (int index = 0; index < PAGES_PER_BANK; index++) begin
        live += bank_count_t'(live_r[bank*PAGES_PER_BANK+index]);
      end
    end

    assign bank_live[bank] = live;

    // Count the free pages the bank holds
    holder_count_t held;

    assign held = holder_count_t'(PAGES_PER_BANK) - holder_count_t'(bump) +
        holder_count_t'(list_count[0]) + holder_count_t'(list_count[1]) +
        holder_count_t'(level) + holder_count_t'(reserved) + holder_count_t'(push_count) +
        holder_count_t'(pending) + holder_count_t'(entry_count) + holder_count_t'(entry_flight);

    // Count the frees of the bank waiting for their verdict
    logic [2:0] verdicts_due;

    always_comb begin
      verdicts_due = '0;
      for (int stage = 0; stage < VERDICT_LATENCY; stage++) begin
        verdicts_due += 3'(verdict_valid_r[stage] && page_bank(verdict_page_r[stage]) == bank_t'(bank));
      end
    end

    // Pointers, levels and the pop pipeline agree
    always_comb begin
      bank_shape_ok[bank] = (level <= CACHE_LEVEL_W'(FREE_CACHE_DEPTH)) &&
          (HOLDER_W'(level) + HOLDER_W'(reserved) + HOLDER_W'(entry_count) +
           HOLDER_W'(entry_flight) <= HOLDER_W'(FREE_CACHE_DEPTH)) &&
          (pending == verdicts_due) &&
          (HOLDER_W'(pending) + HOLDER_W'(push_count) <= HOLDER_W'(PUSH_DEPTH)) &&
          (entry_count <= 3'(ENTRY_DEPTH)) &&
          (entry_write == entry_read + ENTRY_PTR_W'(entry_count)) &&
          (entry_flight == audit_count_r[bank]) && (audit_count_r[bank] <= 3'(AUDIT_DEPTH)) &&
          (entry_drop == '0) && (pipe_drop == '0) && !rebuilding[bank] &&
          !u_alloc.g_bank[bank].u_bank.cut_r &&
          (cache_tail == cache_head + CACHE_PTR_W'(level)) &&
          (push_count <= 3'(PUSH_DEPTH)) &&
          (push_write == push_read + PUSH_PTR_W'(push_count)) &&
          (bump <= bank_count_t'(PAGES_PER_BANK)) &&
          (held <= holder_count_t'(PAGES_PER_BANK)) &&
          (pipe_valid == '0 || bump == bank_count_t'(PAGES_PER_BANK)) &&
          ((BANK_COUNT_W+1)'(list_count[0]) + (BANK_COUNT_W+1)'(list_count[1]) <=
              (BANK_COUNT_W+1)'(PAGES_PER_BANK)) &&
          (reserved == 2'(pipe_valid[0]) + 2'(pipe_valid[1])) &&
          (!(pipe_valid[0] && pipe_valid[1]) || pipe_list[0] != pipe_list[1]) &&
          (!alloc_available[bank] || ((level != '0) && !draining_r[bank]));
      for (int list = 0; list < NUM_LISTS; list++) begin
        bank_shape_ok[bank] &= list_pending[list] ==
            ((pipe_valid[0] && pipe_list[0] == list[0]) || (pipe_valid[1] && pipe_list[1] == list[0]));
      end
    end

    // Link reads in flight carry the next pointer of their list head. The bank keeps its pops in
    // flight oldest first, and this link model answers each one a fixed delay after the pop.
    logic oldest_stage;

    assign oldest_stage = read_valid_r[bank][1];

    always_comb begin
      read_aligned[bank] = (pipe_valid != 2'b10) &&
          ((2'(read_valid_r[bank][0]) + 2'(read_valid_r[bank][1])) ==
           (2'(pipe_valid[0]) + 2'(pipe_valid[1])));
      if (pipe_valid[0]) begin
        read_aligned[bank] &= read_data_r[bank][oldest_stage] ==
            link_r[bank][list_head[pipe_list[0]]];
      end
      if (pipe_valid[1]) begin
        read_aligned[bank] &= read_valid_r[bank][0] &&
            (read_data_r[bank][0] == link_r[bank][list_head[pipe_list[1]]]);
      end
    end
  end

  // Count live pages as the sum of the bank counts
  page_count_t live_count;

  always_comb begin
    live_count = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      live_count += page_count_t'(bank_live[bank]);
    end
  end

  // Sum the bank free counts
  page_count_t bank_sum;

  always_comb begin
    bank_sum = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_sum += page_count_t'(bank_free_count[bank]);
    end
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
  end

  always_comb begin
    if (checks_on) begin
      a_total : assert (free_count == page_count_t'(NUM_PAGES) - live_count + free_slot_sum);
      a_bank_sum : assert (free_count == bank_sum + free_slot_sum);
      a_free_slot_shape : assert (free_slot_shape_ok == '1);
      a_free_slots : assert (free_slots_ok);
      a_no_uncount : assert (u_alloc.uncount_r == '0 && u_alloc.unchecked_r == '0);
    end
  end

  // Reach the bank paths the checks depend on
  always_comb begin
    if (checks_on) begin
      c_pop : cover (alloc_valid);
      c_free : cover (check_valid);
      c_free_slot_full : cover (free_slot_count[0] == free_slot_count_t'(FREE_SLOT_DEPTH));
      c_cache_full : cover (g_owner[0].level == CACHE_LEVEL_W'(FREE_CACHE_DEPTH));
    end
  end

  if (DEEP_COVERS) begin : g_deep_cover
    always_comb begin
      if (checks_on) begin
        c_push_queued : cover (g_owner[0].push_count != '0);
        c_list_push : cover (g_owner[0].push_accept);
        c_list_pop : cover (g_owner[0].pop_accept);
        c_list_refill : cover (u_alloc.g_bank[0].u_bank.response);
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_check
    always_comb begin
      if (checks_on) begin
        if (alloc_valid && i_alloc_bank == bank_t'(bank)) begin
          a_pop_not_live : assert (!live_r[pop_page]);
        end
        a_bank_total :
        assert (bank_free_count[bank] == bank_count_t'(PAGES_PER_BANK) - g_owner[bank].live);
        a_bank_held : assert (holder_count_t'(bank_free_count[bank]) == g_owner[bank].held);
        a_bank_shape : assert (bank_shape_ok[bank]);
        a_read_aligned : assert (read_aligned[bank]);
        a_links : assert (g_owner[bank].links_ok);
        a_distinct : assert (g_owner[bank].distinct);
        a_free_not_live : assert (g_owner[bank].free_not_live);
        a_all_held : assert (g_owner[bank].all_held);
        a_bank_no_loss : assert (g_owner[bank].lost == '0);
      end
    end

    // A cache as deep as the bank holds every free page, so no free reaches the lists
    if (!LISTS_USED) begin : g_idle
      always_comb begin
        if (checks_on) begin
          a_lists_idle : assert (g_owner[bank].lists_idle);
        end
      end
    end
  end
`else
  // Same checks as concurrent assertions for the simulator
  a_total_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      free_count == page_count_t'(NUM_PAGES) - live_count + free_slot_sum)
  else
    $error(
        "%m: free count %0d with %0d live pages, %0d of them slotted",
        free_count,
        live_count,
        free_slot_sum
    );

  a_bank_sum_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) free_count == bank_sum + free_slot_sum)
  else
    $error(
        "%m: free count %0d differs from the bank and free slot sum %0d",
        free_count,
        bank_sum + free_slot_sum
    );

  a_free_slot_shape_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) free_slot_shape_ok == '1)
  else $error("%m: free slot pointers disagree with their counts");

  a_free_slots_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) free_slots_ok)
  else $error("%m: slotted page not live or held in two slot entries");

  a_no_uncount_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      u_alloc.uncount_r == '0 && u_alloc.unchecked_r == '0)
  else $error("%m: a refusal or drop is waiting although none was made");

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_sim
    a_pop_not_live_sim :
    assert property (@(posedge i_clk) disable iff (!checks_on)
        alloc_valid && i_alloc_bank == bank_t'(bank) |-> !live_r[pop_page])
    else $error("%m: page %0d popped while live", pop_page);

    a_bank_total_sim :
    assert property (@(posedge i_clk) disable iff (!checks_on)
        bank_free_count[bank] == bank_count_t'(PAGES_PER_BANK) - g_owner[bank].live)
    else $error("%m: bank free count %0d with %0d live pages", bank_free_count[bank],
                g_owner[bank].live);

    a_bank_no_loss_sim :
    assert property (@(posedge i_clk) disable iff (!checks_on) g_owner[bank].lost == '0)
    else $error("%m: pages lost without a cut");

    a_bank_held_sim :
    assert property (@(posedge i_clk) disable iff (!checks_on)
        holder_count_t'(bank_free_count[bank]) == g_owner[bank].held)
    else $error("%m: bank free count differs from the pages it holds");

    a_bank_shape_sim :
    assert property (@(posedge i_clk) disable iff (!checks_on) bank_shape_ok[bank])
    else $error("%m: bank pointers, levels or pop pipeline disagree");

    a_read_aligned_sim :
    assert property (@(posedge i_clk) disable iff (!checks_on) read_aligned[bank])
    else $error("%m: link read in flight does not match its list head");

    a_links_sim :
    assert property (@(posedge i_clk) disable iff (!checks_on) g_owner[bank].links_ok)
    else $error("%m: free list links differ from the list mirror");

    a_distinct_sim :
    assert property (@(posedge i_clk) disable iff (!checks_on) g_owner[bank].distinct)
    else $error("%m: free index held in two places");

    a_free_not_live_sim :
    assert property (@(posedge i_clk) disable iff (!checks_on) g_owner[bank].free_not_live)
    else $error("%m: live page held as free");

    a_all_held_sim :
    assert property (@(posedge i_clk) disable iff (!checks_on) g_owner[bank].all_held)
    else $error("%m: page neither live nor free");

    if (!LISTS_USED) begin : g_idle
      a_lists_idle_sim :
      assert property (@(posedge i_clk) disable iff (!checks_on) g_owner[bank].lists_idle)
      else $error("%m: list used although the cache holds the whole bank");
    end
  end
`endif

endmodule
