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
    input logic i_restart,

    // Allocation
    output logic                       o_available,
    output logic   [CACHE_LEVEL_W-1:0] o_level,
    output index_t                     o_index,
    input  logic                       i_pop,

    // Frees from the shared free stage
    input  logic   i_free_valid,
    input  index_t i_free_index,
    output logic   o_free_accept,
    input  logic   i_free_counted,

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
    output logic [BANK_COUNT_W-1:0] o_lost_count,
    input  logic                    i_lost_ack,
    output logic                    o_cut,
    output logic                    o_busy
);

  localparam int NUM_LISTS = 2;
  localparam int CACHE_PTR_W = $clog2(FREE_CACHE_DEPTH);
  localparam int OCCUPANCY_W = CACHE_LEVEL_W + 1;
  localparam int REFILL_MARK = FREE_CACHE_DEPTH / 2;
  localparam int PUSH_DEPTH = 4;
  localparam int PUSH_PTR_W = $clog2(PUSH_DEPTH);
  localparam int PUSH_COUNT_W = $clog2(PUSH_DEPTH + 1);
  localparam int RESERVED_W = $clog2(NUM_LISTS + 1);
  localparam logic [BANK_W-1:0] BANK_ID = BANK_W'(BANK);

  typedef logic [BANK_COUNT_W-1:0] bank_count_t;
  typedef logic [CACHE_PTR_W-1:0] cache_ptr_t;
  typedef logic [PUSH_PTR_W-1:0] push_ptr_t;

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

  // Cache of free indices
  index_t      [ FREE_CACHE_DEPTH-1:0] cache_r;
  index_t      [ FREE_CACHE_DEPTH-1:0] cache_nxt;
  cache_ptr_t                          cache_head_r;
  cache_ptr_t                          cache_head_nxt;
  cache_ptr_t                          cache_tail_r;
  cache_ptr_t                          cache_tail_nxt;
  logic        [    CACHE_LEVEL_W-1:0] level_r;
  logic        [    CACHE_LEVEL_W-1:0] level_nxt;
  logic        [       RESERVED_W-1:0] reserved_r;
  logic        [       RESERVED_W-1:0] reserved_nxt;

  // Bump region
  bank_count_t                         bump_r;
  bank_count_t                         bump_nxt;

  // Two interleaved lists
  index_t      [        NUM_LISTS-1:0] list_head_r;
  index_t      [        NUM_LISTS-1:0] list_head_nxt;
  bank_count_t [        NUM_LISTS-1:0] list_count_r;
  bank_count_t [        NUM_LISTS-1:0] list_count_nxt;
  logic        [        NUM_LISTS-1:0] list_pending_r;
  logic        [        NUM_LISTS-1:0] list_pending_nxt;
  logic                                pop_select_r;
  logic                                pop_select_nxt;
  logic                                push_select_r;
  logic                                push_select_nxt;

  // Pops in flight, one stage per cycle of read latency
  logic        [LINK_READ_LATENCY-1:0] pop_pipe_valid_r;
  logic        [LINK_READ_LATENCY-1:0] pop_pipe_valid_nxt;
  logic        [LINK_READ_LATENCY-1:0] pop_pipe_list_r;
  logic        [LINK_READ_LATENCY-1:0] pop_pipe_list_nxt;

  // Frees waiting for a list push
  index_t      [       PUSH_DEPTH-1:0] push_fifo_r;
  index_t      [       PUSH_DEPTH-1:0] push_fifo_nxt;
  push_ptr_t                           push_read_r;
  push_ptr_t                           push_read_nxt;
  push_ptr_t                           push_write_r;
  push_ptr_t                           push_write_nxt;
  logic        [     PUSH_COUNT_W-1:0] push_count_r;
  logic        [     PUSH_COUNT_W-1:0] push_count_nxt;

  // Counts
  bank_count_t                         free_count_r;
  bank_count_t                         free_count_nxt;
  bank_count_t                         lost_r;
  bank_count_t                         lost_nxt;

  // Decisions
  logic        [      OCCUPANCY_W-1:0] occupancy;
  logic                                refill_want;
  logic                                bump_left;
  logic        [        NUM_LISTS-1:0] list_poppable;
  logic                                pop_list;
  logic                                push_list;
  logic                                do_bump;
  logic                                do_pop;
  logic                                do_push;
  logic                                bump_accept;
  logic                                pop_accept;
  logic                                push_accept;
  logic                                response;
  logic                                response_list;
  logic                                cut;
  logic                                free_take;
  logic                                free_to_cache;
  logic                                fifo_put;
  logic                                refill_put;
  index_t                              refill_index;

  assign occupancy   = OCCUPANCY_W'(level_r) + OCCUPANCY_W'(reserved_r);
  assign refill_want = i_awake && !i_draining && (occupancy < OCCUPANCY_W'(REFILL_MARK));
  assign bump_left   = (bump_r != bank_count_t'(PAGES_PER_BANK));

  for (genvar list = 0; list < NUM_LISTS; list++) begin : g_poppable
    assign list_poppable[list] = (list_count_r[list] != '0) && !list_pending_r[list];
  end

  // Pick lists, alternating
  assign pop_list = list_poppable[pop_select_r] ? pop_select_r : !pop_select_r;
  assign push_list = list_pending_r[push_select_r] ? !push_select_r : push_select_r;

  // Refill from the bump region first, then by list pops; pushes take the idle slots
  assign do_bump = refill_want && bump_left;
  assign do_pop = refill_want && !bump_left && (list_poppable != '0);
  assign do_push = i_awake && !do_bump && !do_pop && (push_count_r != '0) && (list_pending_r != '1);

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

  // Pop responses
  assign response = i_awake && pop_pipe_valid_r[LINK_READ_LATENCY-1];
  assign response_list = pop_pipe_list_r[LINK_READ_LATENCY-1];
  assign cut = response && i_list_uncorrectable;

  // Free placement
  assign o_free_accept = (occupancy < OCCUPANCY_W'(FREE_CACHE_DEPTH)) ||
      (push_count_r != PUSH_COUNT_W'(PUSH_DEPTH));
  assign free_take = i_free_valid && o_free_accept;
  assign free_to_cache = free_take && ((occupancy < OCCUPANCY_W'(FREE_CACHE_DEPTH)) || i_pop);
  assign fifo_put = free_take && !free_to_cache;

  // Bump and pop arrivals never meet, as pops start only once the bump region is empty
  assign refill_put = bump_accept || response;
  assign refill_index = bump_accept ? bump_r[INDEX_W-1:0] : list_head_r[response_list];

  // Cache update
  always_comb begin
    cache_nxt = cache_r;
    if (free_to_cache) begin
      cache_nxt[cache_tail_r] = i_free_index;
    end
    if (refill_put) begin
      cache_nxt[cache_step(cache_tail_r, {1'b0, free_to_cache})] = refill_index;
    end
  end

  always_comb begin
    cache_head_nxt = cache_step(cache_head_r, {1'b0, i_pop});
    cache_tail_nxt = cache_step(cache_tail_r, 2'(free_to_cache) + 2'(refill_put));
    level_nxt = level_r + CACHE_LEVEL_W'(free_to_cache) + CACHE_LEVEL_W'(refill_put) -
        CACHE_LEVEL_W'(i_pop);
    reserved_nxt = reserved_r + RESERVED_W'(pop_accept) - RESERVED_W'(response);
    if (i_restart) begin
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

    // Take the next head; an uncorrectable next pointer cuts the rest of the list
    if (response) begin
      list_head_nxt[response_list] = page_index(i_list_rdata);
      list_pending_nxt[response_list] = 1'b0;
      if (i_list_uncorrectable) begin
        list_count_nxt[response_list] = '0;
      end
    end

    if (i_restart) begin
      list_count_nxt   = '0;
      list_pending_nxt = '0;
      pop_select_nxt   = 1'b0;
      push_select_nxt  = 1'b0;
    end
  end

  // Pop pipeline
  always_comb begin
    pop_pipe_valid_nxt = {pop_pipe_valid_r[LINK_READ_LATENCY-2:0], pop_accept};
    pop_pipe_list_nxt  = {pop_pipe_list_r[LINK_READ_LATENCY-2:0], pop_list};
    if (i_restart) begin
      pop_pipe_valid_nxt = '0;
    end
  end

  // Push FIFO
  always_comb begin
    push_fifo_nxt  = push_fifo_r;
    push_read_nxt  = push_read_r;
    push_write_nxt = push_write_r;
    if (fifo_put) begin
      push_fifo_nxt[push_write_r] = i_free_index;
      push_write_nxt = push_step(push_write_r);
    end
    if (push_accept) begin
      push_read_nxt = push_step(push_read_r);
    end
    push_count_nxt = push_count_r + PUSH_COUNT_W'(fifo_put) - PUSH_COUNT_W'(push_accept);
    if (i_restart) begin
      push_read_nxt  = '0;
      push_write_nxt = '0;
      push_count_nxt = '0;
    end
  end

  // Free and lost counts
  always_comb begin
    lost_nxt = i_lost_ack ? '0 : lost_r;
    if (cut) begin
      lost_nxt = lost_nxt + list_count_r[response_list];
    end
    free_count_nxt = free_count_r + bank_count_t'(i_free_counted) - bank_count_t'(i_pop) -
        (i_lost_ack ? lost_r : '0);
    if (i_restart) begin
      lost_nxt = '0;
      free_count_nxt = bank_count_t'(PAGES_PER_BANK);
    end
  end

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
      push_read_r <= '0;
      push_write_r <= '0;
      push_count_r <= '0;
      lost_r <= '0;
      free_count_r <= bank_count_t'(PAGES_PER_BANK);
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
      push_read_r <= push_read_nxt;
      push_write_r <= push_write_nxt;
      push_count_r <= push_count_nxt;
      lost_r <= lost_nxt;
      free_count_r <= free_count_nxt;
    end
  end

  // Page indices carry no reset
  always_ff @(posedge i_clk) begin
    cache_r <= cache_nxt;
    list_head_r <= list_head_nxt;
    pop_pipe_list_r <= pop_pipe_list_nxt;
    push_fifo_r <= push_fifo_nxt;
  end

  assign o_available = i_awake && !i_draining && (level_r != '0);
  assign o_level = level_r;
  assign o_index = cache_r[cache_head_r];
  assign o_free_count = free_count_r;
  assign o_lost_count = lost_r;
  assign o_cut = cut;

  // Report frees and list accesses still to reach the link bank
  assign o_busy = i_free_valid || (push_count_r != '0) || (pop_pipe_valid_r != '0) ||
      (reserved_r != '0);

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
      bank_count_t'(i_free_valid) + lost_r;

  a_pop_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_pop |-> o_available)
  else $error("%m: pop of an empty or unavailable cache");

  a_cache_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      occupancy <= OCCUPANCY_W'(FREE_CACHE_DEPTH))
  else $error("%m: cache over-full");

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      fifo_put |-> push_count_r != PUSH_COUNT_W'(PUSH_DEPTH))
  else $error("%m: push FIFO overflow");

  a_response_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_awake |-> i_list_rvalid == pop_pipe_valid_r[LINK_READ_LATENCY-1])
  else $error("%m: list read response out of step with its pop");

  a_count_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_awake |-> free_count_r == held_count)
  else $error("%m: free count %0d does not match held pages %0d", free_count_r, held_count);

  a_next_in_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      response && !i_list_uncorrectable && list_count_r[response_list] != '0
      |-> page_bank(
      i_list_rdata
  ) == BANK_ID)
  else $error("%m: list pointer leaves its bank");

  a_free_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_free_valid |-> i_awake)
  else $error("%m: free into a sleeping bank");

  a_restart_all_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_restart |-> free_count_r == bank_count_t'(PAGES_PER_BANK) && !i_awake)
  else $error("%m: bank restarted with pages in use or while awake");

  a_restart_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_restart |-> pop_pipe_valid_r == '0 && push_count_r == '0)
  else $error("%m: bank restarted with a list access pending");

  a_asleep_no_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !i_awake |-> !o_list_valid && !o_available)
  else $error("%m: list access or allocation while the bank sleeps");

  a_sleep_all_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $fell(
      i_awake
  ) |-> $past(
      free_count_r
  ) == bank_count_t'(PAGES_PER_BANK))
  else $error("%m: bank put to sleep with pages in use");
`endif

endmodule
