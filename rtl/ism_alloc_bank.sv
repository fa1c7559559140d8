// Allocator bank free pages

module ism_alloc_bank
  import ism_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_awake,
    input logic i_draining,
    input logic i_drain_start,
    input logic i_restart,

    // Allocation
    output logic                       o_available,
    output logic   [CACHE_LEVEL_W-1:0] o_level,
    output index_t                     o_index,
    input  logic                       i_pop,

    // Frees: counted when taken, placed at their audit verdict
    input  logic   i_free_taken,
    output logic   o_free_room,
    input  logic   i_verdict_valid,
    input  index_t i_verdict_index,
    input  logic   i_verdict_refused,
    input  logic   i_verdict_push,
    output logic   o_free_dropped,

    // Pages entering the cache, checked by the audit
    output logic   o_entry_valid,
    output index_t o_entry_index,
    input  logic   i_entry_ready,
    input  logic   i_entry_done,
    input  logic   i_entry_refused,
    input  index_t i_entry_index,
    output logic   o_entry_refused,

    // Free-list rebuild
    output logic   o_rebuilding,
    input  logic   i_rebuild_done,
    input  logic   i_rebuild_push_valid,
    input  index_t i_rebuild_push_index,
    output logic   o_rebuild_push_ready,

    // Link list port
    output logic   o_list_valid,
    output logic   o_list_write,
    output logic   o_list_null,
    output index_t o_list_index,
    output page_t  o_list_wdata,
    input  logic   i_list_ready,
    input  logic   i_list_rvalid,
    input  page_t  i_list_rdata,
    input  logic   i_list_uncorrectable,

    // Counts
    output logic [BANK_COUNT_W-1:0] o_free_count,
    output logic                    o_holds_free,
    output logic [BANK_COUNT_W-1:0] o_lost_count,
    input  logic                    i_lost_ack,
    output logic [BANK_COUNT_W-1:0] o_bump,
    output logic                    o_cut,
    output logic                    o_busy
);

  localparam int NUM_LISTS = 2;
  localparam int CACHE_PTR_W = $clog2(FREE_CACHE_DEPTH);
  localparam int OCCUPANCY_W = CACHE_LEVEL_W + 1;
  // Refill only to half, so that the frees of a frame find room in the cache rather than going
  // onto the lists while the pages that replaced them came from the bump region or a pop
  localparam int REFILL_MARK = FREE_CACHE_DEPTH / 2;
  localparam int PUSH_DEPTH = 4;
  localparam int PUSH_PTR_W = $clog2(PUSH_DEPTH);
  localparam int PUSH_COUNT_W = $clog2(PUSH_DEPTH + 1);
  localparam int SLACK_W = PUSH_COUNT_W + 1;
  localparam int ENTRY_DEPTH = 4;
  localparam int ENTRY_PTR_W = $clog2(ENTRY_DEPTH);
  localparam int ENTRY_COUNT_W = $clog2(ENTRY_DEPTH + 1);
  localparam int FLIGHT_W = 3;
  localparam int RESERVED_W = $clog2(NUM_LISTS + 1);
  localparam logic [BANK_W-1:0] BANK_ID = BANK_W'(BANK);

  typedef logic [BANK_COUNT_W-1:0] bank_count_t;
  typedef logic [CACHE_PTR_W-1:0] cache_ptr_t;
  typedef logic [PUSH_PTR_W-1:0] push_ptr_t;
  typedef logic [ENTRY_PTR_W-1:0] entry_ptr_t;
  typedef logic [FLIGHT_W-1:0] flight_t;

  function automatic cache_ptr_t cache_step(cache_ptr_t ptr, logic [1:0] step);
    logic [CACHE_PTR_W:0] sum;
    sum = {1'b0, ptr} + (CACHE_PTR_W + 1)'(step);
    if (sum >= (CACHE_PTR_W + 1)'(FREE_CACHE_DEPTH)) begin
      sum = sum - (CACHE_PTR_W + 1)'(FREE_CACHE_DEPTH);
    end
    return sum[CACHE_PTR_W-1:0];
  endfunction

  function automatic push_ptr_t push_step(push_ptr_t ptr);
    return (ptr == push_ptr_t'(PUSH_DEPTH - 1)) ? '0 : ptr + push_ptr_t'(1);
  endfunction

  function automatic entry_ptr_t entry_step(entry_ptr_t ptr);
    return (ptr == entry_ptr_t'(ENTRY_DEPTH - 1)) ? '0 : ptr + entry_ptr_t'(1);
  endfunction

  // Cache of free indices
  index_t      [FREE_CACHE_DEPTH-1:0] cache_r;
  index_t      [FREE_CACHE_DEPTH-1:0] cache_nxt;
  cache_ptr_t                         cache_head_r;
  cache_ptr_t                         cache_head_nxt;
  cache_ptr_t                         cache_tail_r;
  cache_ptr_t                         cache_tail_nxt;
  logic        [   CACHE_LEVEL_W-1:0] level_r;
  logic        [   CACHE_LEVEL_W-1:0] level_nxt;
  logic        [      RESERVED_W-1:0] reserved_r;
  logic        [      RESERVED_W-1:0] reserved_nxt;

  // Bump region
  bank_count_t                        bump_r;
  bank_count_t                        bump_nxt;

  // Two interleaved lists
  index_t      [       NUM_LISTS-1:0] list_head_r;
  index_t      [       NUM_LISTS-1:0] list_head_nxt;
  bank_count_t [       NUM_LISTS-1:0] list_count_r;
  bank_count_t [       NUM_LISTS-1:0] list_count_nxt;
  logic        [       NUM_LISTS-1:0] list_pending_r;
  logic        [       NUM_LISTS-1:0] list_pending_nxt;
  logic                               pop_select_r;
  logic                               pop_select_nxt;
  logic                               push_select_r;
  logic                               push_select_nxt;

  // Pops in flight, oldest first, at most one per list; a cut drops them
  logic        [       NUM_LISTS-1:0] pop_pipe_valid_r;
  logic        [       NUM_LISTS-1:0] pop_pipe_valid_nxt;
  logic        [       NUM_LISTS-1:0] pop_pipe_list_r;
  logic        [       NUM_LISTS-1:0] pop_pipe_list_nxt;
  logic        [       NUM_LISTS-1:0] pop_pipe_drop_r;
  logic        [       NUM_LISTS-1:0] pop_pipe_drop_nxt;

  // Frees waiting for a list push
  index_t      [      PUSH_DEPTH-1:0] push_fifo_r;
  index_t      [      PUSH_DEPTH-1:0] push_fifo_nxt;
  push_ptr_t                          push_read_r;
  push_ptr_t                          push_read_nxt;
  push_ptr_t                          push_write_r;
  push_ptr_t                          push_write_nxt;
  logic        [    PUSH_COUNT_W-1:0] push_count_r;
  logic        [    PUSH_COUNT_W-1:0] push_count_nxt;

  // Frees taken and not yet judged
  logic        [    PUSH_COUNT_W-1:0] pending_r;
  logic        [    PUSH_COUNT_W-1:0] pending_nxt;
  logic        [         SLACK_W-1:0] push_booked;

  // Refill pages waiting for their audit verdict
  index_t      [     ENTRY_DEPTH-1:0] entry_fifo_r;
  index_t      [     ENTRY_DEPTH-1:0] entry_fifo_nxt;
  entry_ptr_t                         entry_read_r;
  entry_ptr_t                         entry_read_nxt;
  entry_ptr_t                         entry_write_r;
  entry_ptr_t                         entry_write_nxt;
  logic        [   ENTRY_COUNT_W-1:0] entry_count_r;
  logic        [   ENTRY_COUNT_W-1:0] entry_count_nxt;
  flight_t                            entry_flight_r;
  flight_t                            entry_flight_nxt;
  flight_t                            entry_drop_r;
  flight_t                            entry_drop_nxt;
  flight_t                            entry_checking;

  // Rebuild
  logic                               rebuild_r;
  logic                               rebuild_nxt;

  // Offer to the write pipeline, and the power state that list requests take, all registered
  logic                               available_r;
  logic                               available_nxt;
  logic                               refill_allowed_r;
  logic                               push_allowed_r;

  // Counts
  bank_count_t                        free_count_r;
  bank_count_t                        free_count_nxt;
  logic                               holds_free_r;
  logic                               holds_free_nxt;
  bank_count_t                        lost_r;
  bank_count_t                        lost_nxt;
  logic                               cut_r;
  bank_count_t                        lost_at_cut;
  bank_count_t                        free_count_kept;
  bank_count_t                        free_count_popped;

  // Decisions
  logic        [     OCCUPANCY_W-1:0] occupancy;
  logic                               refill_want;
  logic                               bump_left;
  logic        [       NUM_LISTS-1:0] list_poppable;
  logic                               pop_list;
  logic                               push_list;
  logic                               do_bump;
  logic                               do_pop;
  logic                               do_push;
  logic                               bump_accept;
  logic                               pop_accept;
  logic                               push_accept;
  logic                               response;
  logic                               response_list;
  logic                               response_live;
  logic                               cut;
  logic                               verdict_place;
  logic                               verdict_drop;
  logic                               free_to_cache;
  logic                               free_to_list;
  logic                               rebuild_put;
  logic                               fifo_put;
  index_t                             fifo_index;
  logic                               refill_put;
  index_t                             refill_index;
  logic                               entry_send;
  logic                               entry_live;
  logic                               entry_put;
  logic                               entry_refused;

  assign entry_checking = entry_flight_r - entry_drop_r;
  assign occupancy = OCCUPANCY_W'(level_r) + OCCUPANCY_W'(reserved_r) +
      OCCUPANCY_W'(entry_count_r) + OCCUPANCY_W'(entry_checking);

  // Take the power state for list requests from registers. Refills stop at the drain start, a
  // cycle ahead of the drain, and a push a cycle late at a shutdown finds its FIFO empty, as the
  // power manager shuts down only an idle bank.
  assign refill_want = refill_allowed_r && !rebuild_r && (occupancy < OCCUPANCY_W'(REFILL_MARK));
  assign bump_left = (bump_r != bank_count_t'(PAGES_PER_BANK));

  for (genvar list = 0; list < NUM_LISTS; list++) begin : g_poppable
    assign list_poppable[list] = (list_count_r[list] != '0) && !list_pending_r[list];
  end

  // Pick lists, alternating
  assign pop_list = list_poppable[pop_select_r] ? pop_select_r : !pop_select_r;
  assign push_list = list_pending_r[push_select_r] ? !push_select_r : push_select_r;

  // Refill from the bump region first, then by list pops; pushes take the idle slots
  assign do_bump = refill_want && bump_left && (entry_count_r != ENTRY_COUNT_W'(ENTRY_DEPTH));
  assign do_pop = refill_want && !bump_left && (list_poppable != '0);
  assign do_push = push_allowed_r && !do_bump && !do_pop && (push_count_r != '0) &&
      (list_pending_r != '1);

  assign o_list_valid = do_bump || do_pop || do_push;
  assign o_list_write = !do_pop;
  assign o_list_null = do_bump;

  always_comb begin
    if (do_bump) begin
      o_list_index = bump_r[INDEX_W-1:0];
      o_list_wdata = LINK_NULL;
    end else if (do_pop) begin
      o_list_index = list_head_r[pop_list];
      o_list_wdata = LINK_NULL;
    end else begin
      o_list_index = push_fifo_r[push_read_r];
      o_list_wdata = {BANK_ID, list_head_r[push_list]};
      if (list_count_r[push_list] == '0) begin
        o_list_wdata = LINK_NULL;
      end
    end
  end

  assign bump_accept = do_bump && i_list_ready;
  assign pop_accept = do_pop && i_list_ready;
  assign push_accept = do_push && i_list_ready;

  // Pop responses, in order after a wait in the link's input slot; a response dropped by an
  // earlier cut changes nothing
  assign response = i_awake && i_list_rvalid;
  assign response_list = pop_pipe_list_r[0];
  assign response_live = response && !pop_pipe_drop_r[0];
  assign cut = response_live && i_list_uncorrectable;

  // Free verdicts: a bank under rebuild takes only the frees the scan has passed
  assign verdict_place = i_verdict_valid && !i_verdict_refused && (!rebuild_r || i_verdict_push);
  assign verdict_drop = i_verdict_valid && !i_verdict_refused && rebuild_r && !i_verdict_push;
  // Leave a pop of the same cycle out of the room check, as the pop arrives late from the write
  // pipeline, so a free that meets a full cache goes to a list
  assign free_to_cache = verdict_place && !rebuild_r && (occupancy < OCCUPANCY_W'(FREE_CACHE_DEPTH));
  assign free_to_list = verdict_place && !free_to_cache;

  // Keep a push slot for every free in flight, and one more for a rebuild push
  assign push_booked = SLACK_W'(push_count_r) + SLACK_W'(pending_r);
  assign o_free_room = (push_booked < SLACK_W'(PUSH_DEPTH));
  assign o_rebuild_push_ready = rebuild_r && !i_verdict_valid &&
      (push_booked + SLACK_W'(1) < SLACK_W'(PUSH_DEPTH));
  assign rebuild_put = i_rebuild_push_valid && o_rebuild_push_ready;

  assign fifo_put = free_to_list || rebuild_put;
  assign fifo_index = free_to_list ? i_verdict_index : i_rebuild_push_index;

  // Refill pages go to the audit before the cache; bump and pop arrivals never meet
  assign refill_put = bump_accept || (response_live && !i_list_uncorrectable);
  assign refill_index = bump_accept ? bump_r[INDEX_W-1:0] : list_head_r[response_list];

  assign o_entry_valid = (entry_count_r != '0);
  assign o_entry_index = entry_fifo_r[entry_read_r];
  assign entry_send = o_entry_valid && i_entry_ready;

  assign entry_live = i_entry_done && (entry_drop_r == '0);
  assign entry_put = entry_live && !i_entry_refused;
  assign entry_refused = entry_live && i_entry_refused;

  // Cache update
  always_comb begin
    cache_nxt = cache_r;
    if (free_to_cache) begin
      cache_nxt[cache_tail_r] = i_verdict_index;
    end
    if (entry_put) begin
      cache_nxt[cache_step(cache_tail_r, {1'b0, free_to_cache})] = i_entry_index;
    end
  end

  always_comb begin
    cache_head_nxt = cache_step(cache_head_r, {1'b0, i_pop});
    cache_tail_nxt = cache_step(cache_tail_r, 2'(free_to_cache) + 2'(entry_put));
    level_nxt = level_r + CACHE_LEVEL_W'(free_to_cache) + CACHE_LEVEL_W'(entry_put) -
        CACHE_LEVEL_W'(i_pop);
    reserved_nxt = reserved_r + RESERVED_W'(pop_accept) - RESERVED_W'(response_live);
    if (i_restart || cut) begin
      cache_head_nxt = '0;
      cache_tail_nxt = '0;
      level_nxt = '0;
      reserved_nxt = '0;
    end
  end

  // Restart the bump pointer at shutdown, as the memories lose their contents
  always_comb begin
    bump_nxt = bump_r + bank_count_t'(bump_accept);
    if (i_restart) begin
      bump_nxt = '0;
    end
  end

  // List heads and counts
  always_comb begin
    list_head_nxt = list_head_r;
    list_count_nxt = list_count_r;
    list_pending_nxt = list_pending_r;
    pop_select_nxt = pop_select_r;
    push_select_nxt = push_select_r;

    if (push_accept) begin
      list_head_nxt[push_list] = push_fifo_r[push_read_r];
      list_count_nxt[push_list] = list_count_r[push_list] + bank_count_t'(1);
      push_select_nxt = !push_list;
    end

    if (pop_accept) begin
      list_count_nxt[pop_list] = list_count_r[pop_list] - bank_count_t'(1);
      list_pending_nxt[pop_list] = 1'b1;
      pop_select_nxt = !pop_list;
    end

    if (response) begin
      list_pending_nxt[response_list] = 1'b0;
    end
    if (response_live) begin
      list_head_nxt[response_list] = page_index(i_list_rdata);
    end

    // Drop both lists at an uncorrectable next pointer, and rebuild them from the audit
    if (cut) begin
      list_count_nxt = '0;
    end

    if (i_restart) begin
      list_count_nxt   = '0;
      list_pending_nxt = '0;
      pop_select_nxt   = 1'b0;
      push_select_nxt  = 1'b0;
    end
  end

  // Pops in flight
  always_comb begin
    pop_pipe_valid_nxt = pop_pipe_valid_r;
    pop_pipe_list_nxt  = pop_pipe_list_r;
    pop_pipe_drop_nxt  = pop_pipe_drop_r;
    if (response) begin
      pop_pipe_valid_nxt = {1'b0, pop_pipe_valid_r[1]};
      pop_pipe_list_nxt  = {pop_pipe_list_r[1], pop_pipe_list_r[1]};
      pop_pipe_drop_nxt  = {1'b0, pop_pipe_drop_r[1]};
    end
    if (pop_accept && pop_pipe_valid_nxt[0]) begin
      pop_pipe_valid_nxt[1] = 1'b1;
      pop_pipe_list_nxt[1]  = pop_list;
      pop_pipe_drop_nxt[1]  = 1'b0;
    end else if (pop_accept) begin
      pop_pipe_valid_nxt[0] = 1'b1;
      pop_pipe_list_nxt[0]  = pop_list;
      pop_pipe_drop_nxt[0]  = 1'b0;
    end
    if (cut) begin
      pop_pipe_drop_nxt = '1;
    end
    if (i_restart) begin
      pop_pipe_valid_nxt = '0;
      pop_pipe_drop_nxt  = '0;
    end
  end

  // Push FIFO
  always_comb begin
    push_fifo_nxt  = push_fifo_r;
    push_read_nxt  = push_read_r;
    push_write_nxt = push_write_r;
    if (fifo_put) begin
      push_fifo_nxt[push_write_r] = fifo_index;
      push_write_nxt = push_step(push_write_r);
    end
    if (push_accept) begin
      push_read_nxt = push_step(push_read_r);
    end
    push_count_nxt = push_count_r + PUSH_COUNT_W'(fifo_put) - PUSH_COUNT_W'(push_accept);
    if (i_restart || cut) begin
      push_read_nxt  = '0;
      push_write_nxt = '0;
      push_count_nxt = '0;
    end
  end

  assign pending_nxt = pending_r + PUSH_COUNT_W'(i_free_taken) - PUSH_COUNT_W'(i_verdict_valid);

  // Entry FIFO and the verdicts a cut leaves to be ignored
  always_comb begin
    entry_fifo_nxt  = entry_fifo_r;
    entry_write_nxt = entry_write_r;
    entry_read_nxt  = entry_read_r;
    if (refill_put) begin
      entry_fifo_nxt[entry_write_r] = refill_index;
      entry_write_nxt = entry_step(entry_write_r);
    end
    if (entry_send) begin
      entry_read_nxt = entry_step(entry_read_r);
    end
    entry_count_nxt  = entry_count_r + ENTRY_COUNT_W'(refill_put) - ENTRY_COUNT_W'(entry_send);
    entry_flight_nxt = entry_flight_r + flight_t'(entry_send) - flight_t'(i_entry_done);
    entry_drop_nxt   = entry_drop_r - flight_t'(i_entry_done && (entry_drop_r != '0));
    if (cut) begin
      entry_read_nxt  = '0;
      entry_write_nxt = '0;
      entry_count_nxt = '0;
      entry_drop_nxt  = entry_flight_nxt;
    end
    if (i_restart) begin
      entry_read_nxt   = '0;
      entry_write_nxt  = '0;
      entry_count_nxt  = '0;
      entry_flight_nxt = '0;
      entry_drop_nxt   = '0;
    end
  end

  // Rebuild from the cut until the audit's scan has pushed every free page
  always_comb begin
    rebuild_nxt = rebuild_r;
    if (i_rebuild_done) begin
      rebuild_nxt = 1'b0;
    end
    if (cut) begin
      rebuild_nxt = 1'b1;
    end
  end

  // Count the pages a cut loses in the cycle after it, from registers, so that no input reaches
  // the lost count. The cut has emptied every place but the bump region, which a pop leaves
  // used up, and the frees awaiting a verdict, so the other free pages are lost.
  assign lost_at_cut = free_count_r - bank_count_t'(pending_r) - (i_lost_ack ? lost_r : '0);

  // Sum the free count without a pop, and select the count with it last, as the pop arrives late
  // from the write pipeline
  assign free_count_kept = free_count_r - (i_lost_ack ? lost_r : '0) -
      bank_count_t'(i_verdict_valid && i_verdict_refused) - bank_count_t'(verdict_drop) -
      bank_count_t'(entry_refused) + bank_count_t'(rebuild_put) + bank_count_t'(i_free_taken);
  assign free_count_popped = free_count_kept - bank_count_t'(1);

  // Free and lost counts: a cut loses every held page, and the scan finds them again
  always_comb begin
    lost_nxt = i_lost_ack ? '0 : lost_r;
    free_count_nxt = i_pop ? free_count_popped : free_count_kept;
    if (cut_r) begin
      lost_nxt = lost_at_cut;
    end
    if (i_restart) begin
      lost_nxt = '0;
      free_count_nxt = bank_count_t'(PAGES_PER_BANK);
    end
  end

  // Flag a nonzero free count from a register, with the late pop selecting last
  assign holds_free_nxt = i_restart ||
      (i_pop ? (free_count_popped != '0) : (free_count_kept != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cache_head_r <= '0;
      cache_tail_r <= '0;
      level_r <= '0;
      reserved_r <= '0;
      bump_r <= '0;
      list_count_r <= '0;
      list_pending_r <= '0;
      pop_select_r <= 1'b0;
      push_select_r <= 1'b0;
      pop_pipe_valid_r <= '0;
      pop_pipe_drop_r <= '0;
      push_read_r <= '0;
      push_write_r <= '0;
      push_count_r <= '0;
      pending_r <= '0;
      entry_read_r <= '0;
      entry_write_r <= '0;
      entry_count_r <= '0;
      entry_flight_r <= '0;
      entry_drop_r <= '0;
      rebuild_r <= 1'b0;
      cut_r <= 1'b0;
      available_r <= 1'b0;
      refill_allowed_r <= 1'b0;
      push_allowed_r <= 1'b0;
      lost_r <= '0;
      free_count_r <= bank_count_t'(PAGES_PER_BANK);
      holds_free_r <= 1'b1;
    end else begin
      cache_head_r <= cache_head_nxt;
      cache_tail_r <= cache_tail_nxt;
      level_r <= level_nxt;
      reserved_r <= reserved_nxt;
      bump_r <= bump_nxt;
      list_count_r <= list_count_nxt;
      list_pending_r <= list_pending_nxt;
      pop_select_r <= pop_select_nxt;
      push_select_r <= push_select_nxt;
      pop_pipe_valid_r <= pop_pipe_valid_nxt;
      pop_pipe_drop_r <= pop_pipe_drop_nxt;
      push_read_r <= push_read_nxt;
      push_write_r <= push_write_nxt;
      push_count_r <= push_count_nxt;
      pending_r <= pending_nxt;
      entry_read_r <= entry_read_nxt;
      entry_write_r <= entry_write_nxt;
      entry_count_r <= entry_count_nxt;
      entry_flight_r <= entry_flight_nxt;
      entry_drop_r <= entry_drop_nxt;
      rebuild_r <= rebuild_nxt;
      cut_r <= cut;
      available_r <= available_nxt;
      refill_allowed_r <= i_awake && !i_draining && !i_drain_start;
      push_allowed_r <= i_awake;
      lost_r <= lost_nxt;
      free_count_r <= free_count_nxt;
      holds_free_r <= holds_free_nxt;
    end
  end

  // Page indices carry no reset
  always_ff @(posedge i_clk) begin
    cache_r <= cache_nxt;
    list_head_r <= list_head_nxt;
    pop_pipe_list_r <= pop_pipe_list_nxt;
    push_fifo_r <= push_fifo_nxt;
    entry_fifo_r <= entry_fifo_nxt;
  end

  // Offer the bank from a register. A drain start withdraws the offer before the power manager
  // shows the bank draining, so a pop never meets a drain that the offer did not see.
  assign available_nxt = i_awake && !i_draining && !i_drain_start && !rebuild_nxt &&
      (level_nxt != '0);

  assign o_available = available_r;
  assign o_level = level_r;
  assign o_index = cache_r[cache_head_r];
  assign o_free_dropped = verdict_drop;
  assign o_entry_refused = entry_refused;
  assign o_rebuilding = rebuild_r;
  assign o_free_count = free_count_r;
  assign o_holds_free = holds_free_r;
  assign o_lost_count = lost_r;
  assign o_bump = bump_r;
  assign o_cut = cut;

  // Report frees, refills and list accesses still to reach the link bank, and a rebuild
  assign o_busy = (pending_r != '0) || (push_count_r != '0) || (pop_pipe_valid_r != '0) ||
      (reserved_r != '0) || (entry_count_r != '0) || (entry_flight_r != '0) || rebuild_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  bank_count_t held_count;

  assign held_count = bank_count_t'(PAGES_PER_BANK) - bump_r + list_count_r[0] + list_count_r[1] +
      bank_count_t'(level_r) + bank_count_t'(reserved_r) + bank_count_t'(push_count_r) +
      bank_count_t'(pending_r) + bank_count_t'(entry_count_r) +
      bank_count_t'(entry_checking) + lost_r;

  a_holds_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      holds_free_r == (free_count_r != '0))
  else $error("%m: free flag %0d disagrees with the free count %0d", holds_free_r, free_count_r);

  a_lost_at_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      cut_r |-> bump_r == bank_count_t'(PAGES_PER_BANK) && list_count_r == '0 && level_r == '0 &&
      reserved_r == '0 && push_count_r == '0 && entry_count_r == '0 && entry_checking == '0)
  else $error("%m: free pages other than pending frees kept past a cut");

  a_pop_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_pop |-> o_available)
  else $error("%m: pop of an empty or unavailable cache");

  a_available_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_available |-> i_awake && !i_draining && !rebuild_r && (level_r != '0))
  else $error("%m: bank offered while asleep, draining, rebuilt or empty");

  a_cache_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      occupancy <= OCCUPANCY_W'(FREE_CACHE_DEPTH))
  else $error("%m: cache over-full");

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      fifo_put |-> push_count_r != PUSH_COUNT_W'(PUSH_DEPTH))
  else $error("%m: push FIFO overflow");

  a_free_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      push_booked <= SLACK_W'(PUSH_DEPTH))
  else $error("%m: more frees in flight than push slots");

  a_entry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      refill_put |-> entry_count_r != ENTRY_COUNT_W'(ENTRY_DEPTH) || entry_send)
  else $error("%m: entry FIFO overflow");

  a_entry_verdict_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_entry_done |-> entry_flight_r != '0)
  else $error("%m: entry verdict with no entry in flight");

  a_verdict_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_verdict_valid |-> pending_r != '0)
  else $error("%m: free verdict with no free in flight");

  a_response_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_awake && i_list_rvalid |-> pop_pipe_valid_r[0])
  else $error("%m: list read response out of step with its pop");

  a_count_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || cut_r)
      i_awake |-> free_count_r == held_count)
  else $error("%m: free count %0d does not match held pages %0d", free_count_r, held_count);

  a_next_in_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      response_live && !i_list_uncorrectable && list_count_r[response_list] != '0
      |-> page_bank(
      i_list_rdata
  ) == BANK_ID)
  else $error("%m: list pointer leaves its bank");

  a_free_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (i_free_taken || i_verdict_valid) |-> i_awake)
  else $error("%m: free into a sleeping bank");

  a_no_pop_in_rebuild :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      rebuild_r |-> !pop_accept && !bump_accept && !o_available)
  else $error("%m: refill or allocation during a rebuild");

  a_cut_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) cut |-> !rebuild_r)
  else $error("%m: list cut during a rebuild");

  a_restart_all_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_restart |-> free_count_r == bank_count_t'(PAGES_PER_BANK) && !i_awake)
  else $error("%m: bank restarted with pages in use or while awake");

  a_restart_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_restart |-> pop_pipe_valid_r == '0 && push_count_r == '0 && pending_r == '0 &&
      entry_count_r == '0 && entry_flight_r == '0 && !rebuild_r)
  else $error("%m: bank restarted with a list access, free or refill pending");

  a_asleep_no_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !i_awake |-> !o_list_valid && !o_available && !o_entry_valid)
  else $error("%m: list access or allocation while the bank sleeps");

  // Count one edge since reset, the longest look-back below. The checks that look back wait
  // for it, so that none of them compares a value from before a reset.
  logic look_back_on;

  ism_look_back u_look_back (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (look_back_on)
  );

  a_sleep_all_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on) $fell(
      i_awake
  ) |-> $past(
      free_count_r
  ) == bank_count_t'(PAGES_PER_BANK))
  else $error("%m: bank put to sleep with pages in use");
`endif

endmodule
