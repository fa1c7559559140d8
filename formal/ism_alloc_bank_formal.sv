// Allocator bank proof harness

module ism_alloc_bank_formal
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Environment choices
    input logic   i_draining,
    input logic   i_pop_want,
    input logic   i_free_want,
    input index_t i_free_index,
    input logic   i_entry_take,
    input logic   i_entry_answer,
    input logic   i_list_grant,
    input logic   i_chain_want,
    input index_t i_chain_index,
    input page_t  i_chain_next
);

  localparam int NUM_LISTS = 2;
  localparam int CACHE_PTR_W = $clog2(FREE_CACHE_DEPTH);
  localparam int PUSH_DEPTH = 4;
  localparam int PUSH_PTR_W = $clog2(PUSH_DEPTH);
  localparam int ENTRY_DEPTH = 4;
  localparam int ENTRY_PTR_W = $clog2(ENTRY_DEPTH);
  localparam int VERDICT_LATENCY = 3;
  localparam int AUDIT_DEPTH = 4;
  localparam int HOLDER_W = 6;
  localparam bit LISTS_USED = FREE_CACHE_DEPTH < PAGES_PER_BANK;

  typedef logic [BANK_COUNT_W-1:0] bank_count_t;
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

  // Bank ports
  logic                     available;
  logic [CACHE_LEVEL_W-1:0] level_out;
  index_t                   pop_index;
  logic                     pop;
  logic                     free_room;
  logic                     free_dropped;
  logic                     entry_valid;
  index_t                   entry_index;
  logic                     entry_ready;
  logic                     entry_done;
  logic                     entry_refused;
  logic                     rebuilding;
  logic                     rebuild_push_ready;
  logic                     list_valid;
  logic                     list_write;
  logic                     list_null;
  index_t                   list_index;
  page_t                    list_wdata;
  logic                     list_ready;
  logic                     list_rvalid;
  page_t                    list_rdata;
  bank_count_t              free_count;
  bank_count_t              lost_count;
  bank_count_t              bump_out;
  logic                     cut;
  logic                     busy;

  // Shadow ownership
  logic   [PAGES_PER_BANK-1:0] live_r;
  logic   [PAGES_PER_BANK-1:0] live_nxt;
  logic                        free_take;

  // Audit model: free verdicts after a fixed latency, cache entries answered in order
  logic   [VERDICT_LATENCY-1:0] verdict_valid_r;
  index_t [VERDICT_LATENCY-1:0] verdict_index_r;
  index_t [    AUDIT_DEPTH-1:0] audit_index_r;
  logic   [                2:0] audit_count_r;
  logic                         entry_send;

  // Link memory model
  page_t  [PAGES_PER_BANK-1:0]    link_r;
  logic   [LINK_READ_LATENCY-1:0] read_valid_r;
  page_t  [LINK_READ_LATENCY-1:0] read_data_r;
  logic                           list_accept;
  logic                           chain_write;

  // Drains as the power manager starts them: announced for one cycle, then shown as draining
  logic draining_r;
  logic drain_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r <= 1'b0;
    end else begin
      draining_r <= i_draining;
    end
  end

  assign drain_start = i_draining && !draining_r;

  ism_alloc_bank #(
      .BANK(0)
  ) u_bank (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_awake             (1'b1),
      .i_draining          (draining_r),
      .i_drain_start       (drain_start),
      .i_restart           (1'b0),
      .o_available         (available),
      .o_level             (level_out),
      .o_index             (pop_index),
      .i_pop               (pop),
      .i_free_taken        (free_take),
      .o_free_room         (free_room),
      .i_verdict_valid     (verdict_valid_r[VERDICT_LATENCY-1]),
      .i_verdict_index     (verdict_index_r[VERDICT_LATENCY-1]),
      .i_verdict_refused   (1'b0),
      .i_verdict_push      (1'b0),
      .o_free_dropped      (free_dropped),
      .o_entry_valid       (entry_valid),
      .o_entry_index       (entry_index),
      .i_entry_ready       (entry_ready),
      .i_entry_done        (entry_done),
      .i_entry_refused     (1'b0),
      .i_entry_index       (audit_index_r[0]),
      .o_entry_refused     (entry_refused),
      .o_rebuilding        (rebuilding),
      .i_rebuild_done      (1'b0),
      .i_rebuild_push_valid(1'b0),
      .i_rebuild_push_index('0),
      .o_rebuild_push_ready(rebuild_push_ready),
      .o_list_valid        (list_valid),
      .o_list_write        (list_write),
      .o_list_null         (list_null),
      .o_list_index        (list_index),
      .o_list_wdata        (list_wdata),
      .i_list_ready        (list_ready),
      .i_list_rvalid       (list_rvalid),
      .i_list_rdata        (list_rdata),
      .i_list_uncorrectable(1'b0),
      .o_free_count        (free_count),
      .o_lost_count        (lost_count),
      .i_lost_ack          (1'b0),
      .o_bump              (bump_out),
      .o_cut               (cut),
      .o_busy              (busy)
  );

  // Pop only when the bank offers a page
  assign pop = i_pop_want && available;

  // Free only live pages, when the bank has a push slot for them
  assign free_take = i_free_want && live_r[i_free_index] && free_room;

  always_comb begin
    live_nxt = live_r;
    if (pop) begin
      live_nxt[pop_index] = 1'b1;
    end
    if (free_take) begin
      live_nxt[i_free_index] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= live_nxt;
    end
  end

  // Answer every free three cycles after its take, never refused, as only live pages are freed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_valid_r <= '0;
    end else begin
      verdict_valid_r <= {verdict_valid_r[VERDICT_LATENCY-2:0], free_take};
    end
    verdict_index_r <= {verdict_index_r[VERDICT_LATENCY-2:0], i_free_index};
  end

  // Take cache entries and answer them in order at will, never refused
  assign entry_ready = i_entry_take && (audit_count_r < 3'(AUDIT_DEPTH));
  assign entry_send  = entry_valid && entry_ready;
  assign entry_done  = i_entry_answer && (audit_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      audit_count_r <= '0;
    end else begin
      audit_count_r <= audit_count_r + 3'(entry_send) - 3'(entry_done);
    end
    if (entry_done) begin
      audit_index_r <= {audit_index_r[0], audit_index_r[AUDIT_DEPTH-1:1]};
      if (entry_send) begin
        audit_index_r[audit_count_r-3'(1)] <= entry_index;
      end
    end else if (entry_send) begin
      audit_index_r[audit_count_r[ENTRY_PTR_W-1:0]] <= entry_index;
    end
  end

  // Grant list accesses in any pattern, answer reads after the link latency
  assign list_ready  = list_valid && i_list_grant;
  assign list_accept = list_valid && list_ready;
  assign chain_write = i_chain_want && !list_accept && live_r[i_chain_index];

  always_ff @(posedge i_clk) begin
    if (list_accept && list_write) begin
      link_r[list_index] <= list_null ? LINK_NULL : list_wdata;
    end else if (chain_write) begin
      link_r[i_chain_index] <= i_chain_next;
    end
    read_data_r <= {read_data_r[LINK_READ_LATENCY-2:0], link_r[list_index]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
    end else begin
      read_valid_r <= {read_valid_r[LINK_READ_LATENCY-2:0], list_accept && !list_write};
    end
  end

  assign list_rvalid = read_valid_r[LINK_READ_LATENCY-1];
  assign list_rdata  = read_data_r[LINK_READ_LATENCY-1];

  // Bank state, read through the hierarchy
  index_t      [FREE_CACHE_DEPTH-1:0] cache;
  cache_ptr_t                         cache_head;
  cache_ptr_t                         cache_tail;
  logic        [   CACHE_LEVEL_W-1:0] level;
  logic        [                 1:0] reserved;
  bank_count_t                        bump;
  index_t      [       NUM_LISTS-1:0] list_head;
  bank_count_t [       NUM_LISTS-1:0] list_count;
  logic        [       NUM_LISTS-1:0] list_pending;
  logic        [LINK_READ_LATENCY-1:0] pipe_valid;
  logic        [LINK_READ_LATENCY-1:0] pipe_list;
  index_t      [      PUSH_DEPTH-1:0] push_fifo;
  push_ptr_t                          push_read;
  push_ptr_t                          push_write;
  logic        [                 2:0] push_count;
  logic                               push_accept;
  logic                               push_list;
  logic                               pop_accept;
  logic                               pop_list;
  logic        [                 2:0] pending;
  index_t      [     ENTRY_DEPTH-1:0] entry_fifo;
  entry_ptr_t                         entry_read;
  entry_ptr_t                         entry_write;
  logic        [                 2:0] entry_count;
  logic        [                 2:0] entry_flight;
  logic        [                 2:0] entry_drop;
  logic        [LINK_READ_LATENCY-1:0] pipe_drop;

  assign cache        = u_bank.cache_r;
  assign cache_head   = u_bank.cache_head_r;
  assign cache_tail   = u_bank.cache_tail_r;
  assign level        = u_bank.level_r;
  assign reserved     = u_bank.reserved_r;
  assign bump         = u_bank.bump_r;
  assign list_head    = u_bank.list_head_r;
  assign list_count   = u_bank.list_count_r;
  assign list_pending = u_bank.list_pending_r;
  assign pipe_valid   = u_bank.pop_pipe_valid_r;
  assign pipe_list    = u_bank.pop_pipe_list_r;
  assign push_fifo    = u_bank.push_fifo_r;
  assign push_read    = u_bank.push_read_r;
  assign push_write   = u_bank.push_write_r;
  assign push_count   = u_bank.push_count_r;
  assign push_accept  = u_bank.push_accept;
  assign push_list    = u_bank.push_list;
  assign pop_accept   = u_bank.pop_accept;
  assign pop_list     = u_bank.pop_list;
  assign pending      = u_bank.pending_r;
  assign entry_fifo   = u_bank.entry_fifo_r;
  assign entry_read   = u_bank.entry_read_r;
  assign entry_write  = u_bank.entry_write_r;
  assign entry_count  = u_bank.entry_count_r;
  assign entry_flight = u_bank.entry_flight_r;
  assign entry_drop   = u_bank.entry_drop_r;
  assign pipe_drop    = u_bank.pop_pipe_drop_r;

  // Mirror each list as an array, head first
  index_t [NUM_LISTS-1:0][PAGES_PER_BANK-1:0] ghost_r;

  always_ff @(posedge i_clk) begin
    for (int list = 0; list < NUM_LISTS; list++) begin
      if (push_accept && push_list == list[0]) begin
        ghost_r[list] <= {ghost_r[list][PAGES_PER_BANK-2:0], list_index};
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
        links_ok &= ghost_r[list][0] ==
            (list_pending[list] ? page_index(link_r[list_head[list]]) : list_head[list]);
      end
      for (int step = 1; step < PAGES_PER_BANK; step++) begin
        if (bank_count_t'(step) < list_count[list]) begin
          links_ok &= ghost_r[list][step] == page_index(link_r[ghost_r[list][step-1]]);
        end
      end
    end
  end

  // List every place a free index can sit
  localparam int PUSH_SLOTS = LISTS_USED ? PUSH_DEPTH : 0;
  localparam int PENDING_SLOTS = LISTS_USED ? NUM_LISTS : 0;
  localparam int CHAIN_SLOTS = LISTS_USED ? PAGES_PER_BANK : 0;
  localparam int CACHE_BASE = PAGES_PER_BANK;
  localparam int PUSH_BASE = CACHE_BASE + FREE_CACHE_DEPTH;
  localparam int PENDING_BASE = PUSH_BASE + PUSH_SLOTS;
  localparam int CHAIN_BASE = PENDING_BASE + PENDING_SLOTS;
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
      slot_valid[CACHE_BASE+slot] = CACHE_LEVEL_W'(cache_distance(cache_head, cache_ptr_t'(slot))) < level;
      slot_index[CACHE_BASE+slot] = cache[slot];
    end
    for (int slot = 0; slot < PUSH_SLOTS; slot++) begin
      slot_valid[PUSH_BASE+slot] = 3'(push_distance(push_read, push_ptr_t'(slot))) < push_count;
      slot_index[PUSH_BASE+slot] = push_fifo[slot];
    end
    for (int list = 0; list < PENDING_SLOTS; list++) begin
      slot_valid[PENDING_BASE+list] = list_pending[list];
      slot_index[PENDING_BASE+list] = list_head[list];
      for (int step = 0; step < CHAIN_SLOTS; step++) begin
        slot_valid[CHAIN_BASE+list*PAGES_PER_BANK+step] = bank_count_t'(step) < list_count[list];
        slot_index[CHAIN_BASE+list*PAGES_PER_BANK+step] = ghost_r[list][step];
      end
    end
    for (int stage = 0; stage < VERDICT_LATENCY; stage++) begin
      slot_valid[VERDICT_BASE+stage] = verdict_valid_r[stage];
      slot_index[VERDICT_BASE+stage] = verdict_index_r[stage];
    end
    for (int slot = 0; slot < ENTRY_DEPTH; slot++) begin
      slot_valid[ENTRY_BASE+slot] = 3'(entry_distance(entry_read, entry_ptr_t'(slot))) < entry_count;
      slot_index[ENTRY_BASE+slot] = entry_fifo[slot];
    end
    for (int slot = 0; slot < AUDIT_DEPTH; slot++) begin
      slot_valid[AUDIT_BASE+slot] = 3'(slot) < audit_count_r;
      slot_index[AUDIT_BASE+slot] = audit_index_r[slot];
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
      if (slot_valid[slot] && live_r[slot_index[slot]]) begin
        free_not_live = 1'b0;
      end
    end
  end

  always_comb begin
    all_held = 1'b1;
    for (int index = 0; index < PAGES_PER_BANK; index++) begin
      logic found;
      found = live_r[index];
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        found |= slot_valid[slot] && slot_index[slot] == index_t'(index);
      end
      all_held &= found;
    end
  end

  // Count live and held pages
  bank_count_t   live;
  holder_count_t held;
  logic          lists_idle;

  always_comb begin
    live = '0;
    for (int index = 0; index < PAGES_PER_BANK; index++) begin
      live += bank_count_t'(live_r[index]);
    end
  end

  assign held = holder_count_t'(PAGES_PER_BANK) - holder_count_t'(bump) +
      holder_count_t'(list_count[0]) + holder_count_t'(list_count[1]) + holder_count_t'(level) +
      holder_count_t'(reserved) + holder_count_t'(push_count) + holder_count_t'(pending) +
      holder_count_t'(entry_count) + holder_count_t'(entry_flight);

  // Count the frees waiting for their verdict
  logic [2:0] verdicts_due;

  always_comb begin
    verdicts_due = '0;
    for (int stage = 0; stage < VERDICT_LATENCY; stage++) begin
      verdicts_due += 3'(verdict_valid_r[stage]);
    end
  end

  assign lists_idle = (list_count == '0) && (list_pending == '0) && (pipe_valid == '0) &&
      (push_count == '0) && (reserved == '0);

  // Pointers, levels and the pop pipeline agree
  logic shape_ok;

  always_comb begin
    shape_ok = (level <= CACHE_LEVEL_W'(FREE_CACHE_DEPTH)) &&
        (HOLDER_W'(level) + HOLDER_W'(reserved) + HOLDER_W'(entry_count) + HOLDER_W'(entry_flight) <=
         HOLDER_W'(FREE_CACHE_DEPTH)) &&
        (pending == verdicts_due) && (HOLDER_W'(pending) + HOLDER_W'(push_count) <= HOLDER_W'(PUSH_DEPTH)) &&
        (entry_count <= 3'(ENTRY_DEPTH)) && (entry_write == entry_read + ENTRY_PTR_W'(entry_count)) &&
        (entry_flight == audit_count_r) && (audit_count_r <= 3'(AUDIT_DEPTH)) &&
        (entry_drop == '0) && (pipe_drop == '0) && !rebuilding && !u_bank.cut_r &&
        (cache_tail == cache_head + CACHE_PTR_W'(level)) && (push_count <= 3'(PUSH_DEPTH)) &&
        (push_write == push_read + PUSH_PTR_W'(push_count)) &&
        (bump <= bank_count_t'(PAGES_PER_BANK)) && (held <= holder_count_t'(PAGES_PER_BANK)) &&
        (pipe_valid == '0 || bump == bank_count_t'(PAGES_PER_BANK)) &&
        ((BANK_COUNT_W + 1)'(list_count[0]) + (BANK_COUNT_W + 1)'(list_count[1]) <=
         (BANK_COUNT_W + 1)'(PAGES_PER_BANK)) &&
        (reserved == 2'(pipe_valid[0]) + 2'(pipe_valid[1])) &&
        (!(pipe_valid[0] && pipe_valid[1]) || pipe_list[0] != pipe_list[1]) &&
        (!available || ((level != '0) && !draining_r));
    for (int list = 0; list < NUM_LISTS; list++) begin
      shape_ok &= list_pending[list] ==
          ((pipe_valid[0] && pipe_list[0] == list[0]) || (pipe_valid[1] && pipe_list[1] == list[0]));
    end
  end

  // Link reads in flight carry the next pointer of their list head. The bank keeps its pops in
  // flight oldest first, and this link model answers each one a fixed delay after the pop.
  logic read_aligned;
  logic oldest_stage;

  assign oldest_stage = read_valid_r[1];

  always_comb begin
    read_aligned = (pipe_valid != 2'b10) &&
        ((2'(read_valid_r[0]) + 2'(read_valid_r[1])) == (2'(pipe_valid[0]) + 2'(pipe_valid[1])));
    if (pipe_valid[0]) begin
      read_aligned &= read_data_r[oldest_stage] == link_r[list_head[pipe_list[0]]];
    end
    if (pipe_valid[1]) begin
      read_aligned &= read_valid_r[0] && (read_data_r[0] == link_r[list_head[pipe_list[1]]]);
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
      c_list_push : cover (push_accept);
      c_list_pop : cover (pop_accept);
      c_list_refill : cover (u_bank.response);
      c_list_full : cover (list_count[0] + list_count[1] == bank_count_t'(3));
    end
  end

  always_comb begin
    if (checks_on) begin
      if (pop) begin
        a_pop_not_live : assert (!live_r[pop_index]);
      end
      a_bank_total : assert (free_count == bank_count_t'(PAGES_PER_BANK) - live);
      a_bank_held : assert (holder_count_t'(free_count) == held);
      a_bank_shape : assert (shape_ok);
      a_read_aligned : assert (read_aligned);
      a_links : assert (links_ok);
      a_distinct : assert (distinct);
      a_free_not_live : assert (free_not_live);
      a_all_held : assert (all_held);
      a_bank_no_loss : assert (lost_count == '0);
      if (!LISTS_USED) begin
        a_lists_idle : assert (lists_idle);
      end
    end
  end
`else
  // Same checks as concurrent assertions for the simulator
  a_pop_not_live_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) pop |-> !live_r[pop_index])
  else $error("%m: index %0d popped while live", pop_index);

  a_bank_total_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      free_count == bank_count_t'(PAGES_PER_BANK) - live)
  else $error("%m: free count %0d with %0d live pages", free_count, live);

  a_bank_held_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) holder_count_t'(free_count) == held)
  else $error("%m: free count differs from the pages the bank holds");

  a_bank_shape_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) shape_ok)
  else $error("%m: bank pointers, levels or pop pipeline disagree");

  a_read_aligned_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) read_aligned)
  else $error("%m: link read in flight does not match its list head");

  a_links_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) links_ok)
  else $error("%m: free list links differ from the list mirror");

  a_distinct_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) distinct)
  else $error("%m: free index held in two places");

  a_free_not_live_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) free_not_live)
  else $error("%m: live page held as free");

  a_all_held_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) all_held)
  else $error("%m: page neither live nor free");

  a_bank_no_loss_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) lost_count == '0)
  else $error("%m: pages lost without a cut");

  if (!LISTS_USED) begin : g_idle
    a_lists_idle_sim :
    assert property (@(posedge i_clk) disable iff (!checks_on) lists_idle)
    else $error("%m: list used although the cache holds the whole bank");
  end
`endif

endmodule
