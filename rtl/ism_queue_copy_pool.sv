// Copy-entry pool

module ism_queue_copy_pool
  import ism_pkg::*;
#(
    parameter int CACHE_DEPTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    output logic  o_alloc_valid,
    output page_t o_alloc_entry,
    output logic  o_empty,
    input  logic  i_alloc_take,

    // Frees, one per cycle at most
    input  logic  i_free_valid,
    input  page_t i_free_entry,
    output logic  o_free_room,

    // Next-pointer memory port for the free lists
    output logic  o_mem_valid,
    output logic  o_mem_write,
    output page_t o_mem_entry,
    output page_t o_mem_wdata,
    input  logic  i_mem_grant,
    input  page_t i_mem_rdata,

    output logic [PAGE_COUNT_W-1:0] o_free_count
);

  localparam int PTR_W = $clog2(CACHE_DEPTH);
  localparam int COUNT_W = $clog2(CACHE_DEPTH + 1);
  localparam int NUM_LISTS = 2;

  // Spill above this fill, refill below the other
  localparam int SPILL_MARK = CACHE_DEPTH / 2;
  localparam int REFILL_MARK = 4;

  // Grants are held off near the top so that the frees of three grants in flight still fit
  localparam int ROOM_MARK = CACHE_DEPTH - 4;

  // Cache of free entries
  page_t                    cache_r          [CACHE_DEPTH];
  logic  [       PTR_W-1:0] head_ptr_r;
  logic  [       PTR_W-1:0] head_ptr_nxt;
  logic  [       PTR_W-1:0] tail_ptr_r;
  logic  [       PTR_W-1:0] tail_ptr_nxt;
  logic  [     COUNT_W-1:0] count_r;
  logic  [     COUNT_W-1:0] count_nxt;
  logic  [       PTR_W-1:0] last_ptr;
  logic  [       PTR_W-1:0] after_ptr;

  // Never-used region
  logic  [PAGE_COUNT_W-1:0] bump_r;
  logic  [PAGE_COUNT_W-1:0] bump_nxt;
  logic                     bump_left;

  // Free lists threaded through the next-pointer memory
  page_t                    list_head_r      [  NUM_LISTS];
  page_t                    list_head_nxt    [  NUM_LISTS];
  logic  [PAGE_COUNT_W-1:0] list_count_r     [  NUM_LISTS];
  logic  [PAGE_COUNT_W-1:0] list_count_nxt   [  NUM_LISTS];
  logic  [   NUM_LISTS-1:0] list_filled_r;
  logic                     spill_list_r;
  logic                     spill_list_nxt;
  logic                     refill_list_r;
  logic                     refill_list_nxt;

  // Refill read in flight
  logic                     return_valid_r;
  logic                     return_list_r;
  page_t                    return_entry_r;

  // Allocation flags, registered from the next state to keep them off the enqueue decision
  logic                     alloc_valid_r;
  logic                     empty_r;

  // Cycle decisions
  logic                     take_cache;
  logic                     spill_want;
  page_t                    spill_entry;
  logic                     spill_do;
  logic                     refill_want;
  logic                     refill_pick;
  logic                     refill_do;
  logic                     push_free;
  logic                     push_return;
  logic  [       PTR_W-1:0] write_ptr_second;
  logic  [PAGE_COUNT_W-1:0] total_free;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] pointer);
    return (pointer == PTR_W'(CACHE_DEPTH - 1)) ? '0 : pointer + PTR_W'(1);
  endfunction

  function automatic logic [PTR_W-1:0] prev_ptr(logic [PTR_W-1:0] pointer);
    return (pointer == '0) ? PTR_W'(CACHE_DEPTH - 1) : pointer - PTR_W'(1);
  endfunction

  assign bump_left = (bump_r != PAGE_COUNT_W'(NUM_PAGES));
  assign last_ptr = prev_ptr(tail_ptr_r);
  assign after_ptr = next_ptr(tail_ptr_r);

  // Serve allocations from the cache first, then the bump region
  assign take_cache = i_alloc_take && (count_r != '0);
  assign o_alloc_valid = alloc_valid_r;
  assign o_alloc_entry = (count_r != '0) ? cache_r[head_ptr_r] : bump_r[PAGE_W-1:0];
  assign o_empty = empty_r;

  // Spill the newest cached entry. An arriving free takes its place in the cache, because the
  // flush's free comes from its removal, too late to choose the copy store's slots.
  assign spill_want = (count_r > COUNT_W'(SPILL_MARK)) && !return_valid_r;
  assign spill_entry = cache_r[last_ptr];

  // Refill from the list that is not returning this cycle. The lists' empty flags are kept in
  // registers, because the request decides the copy store's slots and so the enqueue fire.
  always_comb begin
    if (return_valid_r) begin
      refill_pick = !return_list_r;
    end else if (list_filled_r[refill_list_r]) begin
      refill_pick = refill_list_r;
    end else begin
      refill_pick = !refill_list_r;
    end
  end

  assign refill_want = !spill_want && !bump_left &&
      ((count_r + COUNT_W'(return_valid_r)) < COUNT_W'(REFILL_MARK)) && list_filled_r[refill_pick];

  assign o_mem_valid = spill_want || refill_want;
  assign o_mem_write = spill_want;
  assign o_mem_entry = spill_want ? spill_entry : list_head_r[refill_pick];
  assign o_mem_wdata = list_head_r[spill_list_r];
  assign spill_do = spill_want && i_mem_grant;
  assign refill_do = refill_want && i_mem_grant;

  assign push_free = i_free_valid;
  assign push_return = return_valid_r;
  assign write_ptr_second = push_free ? after_ptr : tail_ptr_r;

  // Update lists
  always_comb begin
    for (int list = 0; list < NUM_LISTS; list++) begin
      list_head_nxt[list]  = list_head_r[list];
      list_count_nxt[list] = list_count_r[list];
    end
    spill_list_nxt  = spill_list_r;
    refill_list_nxt = refill_list_r;
    if (spill_do) begin
      list_head_nxt[spill_list_r]  = spill_entry;
      list_count_nxt[spill_list_r] = list_count_r[spill_list_r] + PAGE_COUNT_W'(1);
      spill_list_nxt               = !spill_list_r;
    end
    if (refill_do) begin
      list_count_nxt[refill_pick] = list_count_r[refill_pick] - PAGE_COUNT_W'(1);
      refill_list_nxt             = !refill_pick;
    end
    if (return_valid_r) begin
      list_head_nxt[return_list_r] = i_mem_rdata;
    end
  end

  // Update cache pointers and bump pointer
  always_comb begin
    head_ptr_nxt = take_cache ? next_ptr(head_ptr_r) : head_ptr_r;
    tail_ptr_nxt = tail_ptr_r;
    count_nxt    = count_r - COUNT_W'(take_cache);
    bump_nxt     = bump_r;
    if (i_alloc_take && (count_r == '0)) begin
      bump_nxt = bump_r + PAGE_COUNT_W'(1);
    end
    if (spill_do && push_free) begin
      tail_ptr_nxt = tail_ptr_r;
    end else if (spill_do) begin
      tail_ptr_nxt = last_ptr;
      count_nxt    = count_nxt - COUNT_W'(1);
    end else begin
      case ({
        push_free, push_return
      })
        2'b11: begin
          tail_ptr_nxt = next_ptr(after_ptr);
          count_nxt    = count_nxt + COUNT_W'(2);
        end
        2'b10, 2'b01: begin
          tail_ptr_nxt = after_ptr;
          count_nxt    = count_nxt + COUNT_W'(1);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_ptr_r      <= '0;
      tail_ptr_r      <= '0;
      count_r         <= '0;
      bump_r          <= '0;
      list_count_r[0] <= '0;
      list_count_r[1] <= '0;
      list_filled_r   <= '0;
      spill_list_r    <= 1'b0;
      refill_list_r   <= 1'b0;
      return_valid_r  <= 1'b0;
      alloc_valid_r   <= 1'b1;
      empty_r         <= 1'b0;
    end else begin
      head_ptr_r <= head_ptr_nxt;
      tail_ptr_r <= tail_ptr_nxt;
      count_r <= count_nxt;
      bump_r <= bump_nxt;
      list_count_r[0] <= list_count_nxt[0];
      list_count_r[1] <= list_count_nxt[1];
      list_filled_r <= {list_count_nxt[1] != '0, list_count_nxt[0] != '0};
      spill_list_r <= spill_list_nxt;
      refill_list_r <= refill_list_nxt;
      return_valid_r <= refill_do;
      alloc_valid_r <= (count_nxt != '0) || (bump_nxt != PAGE_COUNT_W'(NUM_PAGES));
      empty_r         <= (count_nxt == '0) && (bump_nxt == PAGE_COUNT_W'(NUM_PAGES)) &&
          (list_count_nxt[0] == '0) && (list_count_nxt[1] == '0) && !refill_do;
    end
  end

  // Store entries
  always_ff @(posedge i_clk) begin
    list_head_r[0] <= list_head_nxt[0];
    list_head_r[1] <= list_head_nxt[1];
    if (refill_do) begin
      return_list_r  <= refill_pick;
      return_entry_r <= list_head_r[refill_pick];
    end
    if (push_free) begin
      cache_r[spill_do?last_ptr : tail_ptr_r] <= i_free_entry;
    end
    if (push_return) begin
      cache_r[write_ptr_second] <= return_entry_r;
    end
  end

  // Count free entries for the assertions and status
  assign total_free = PAGE_COUNT_W'(count_r) + (PAGE_COUNT_W'(NUM_PAGES) - bump_r) +
      list_count_r[0] + list_count_r[1] + PAGE_COUNT_W'(return_valid_r);
  assign o_free_count = total_free;
  assign o_free_room = (count_r <= COUNT_W'(ROOM_MARK));

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_cache_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) count_r <= COUNT_W'(CACHE_DEPTH))
  else $error("%m: free-entry cache overflow");

  a_take_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_alloc_take |-> o_alloc_valid)
  else $error("%m: allocation from an empty pool");

  a_free_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (count_r == COUNT_W'(CACHE_DEPTH)) |-> !i_free_valid || spill_do)
  else $error("%m: free arrived at a full cache");

  a_total_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) total_free <= PAGE_COUNT_W'(NUM_PAGES))
  else $error("%m: more free entries than the pool holds");

  a_flags_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (alloc_valid_r == ((count_r != '0) || bump_left)) && (empty_r == ((count_r == '0) && !bump_left &&
        (list_count_r[0] == '0) && (list_count_r[1] == '0) && !return_valid_r)))
  else $error("%m: registered allocation flags off the pool state");

  a_list_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (list_filled_r[0] == (list_count_r[0] != '0)) && (list_filled_r[1] == (list_count_r[1] != '0)))
  else $error("%m: list empty flags off the list counts");

  a_bump_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) bump_r <= PAGE_COUNT_W'(NUM_PAGES))
  else $error("%m: bump pointer past the pool");
`endif

endmodule
