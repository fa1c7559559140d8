// Queue flush

module ism_queue_flush
  import ism_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Command and status
    input  logic          i_start,
    input  queue_t        i_start_queue,
    output logic   [31:0] o_status,
    output logic          o_done,

    // Queue held off grants and placements
    output queue_t                  o_queue,
    output logic   [NUM_QUEUES-1:0] o_grant_hold,
    output logic   [NUM_QUEUES-1:0] o_place_hold,
    output logic                    o_walking,

    // Flush slot: grants and enqueue state updates held, the frame state taken first
    output logic o_grant_stall,
    output logic o_enqueue_hold,
    output logic o_state_first,

    // Detach of the queue
    input  logic                     i_fetching,
    output logic                     o_detach,
    input  logic  [PAGE_COUNT_W-1:0] i_count,
    input  page_t                    i_head_entry,
    input  copy_t                    i_head_copy,
    output logic  [PAGE_COUNT_W-1:0] o_entries,

    // Reads of the detached list, in slots the head fetch leaves
    input  logic  i_next_busy,
    output logic  o_next_valid,
    output page_t o_next_entry,
    input  page_t i_fetched_next,
    input  logic  i_copy_busy,
    output logic  o_copy_valid,
    output page_t o_copy_entry,
    input  copy_t i_fetched_copy,

    // Record lookup of the copy being removed
    output copy_t       o_lookup_copy,
    output port_t       o_lookup_port,
    input  logic        i_lookup_bound,
    input  cell_count_t i_lookup_cells,
    input  cell_count_t i_lookup_ingress_cells,

    // Removal of one copy
    output logic    o_remove,
    output logic    o_free_valid,
    output page_t   o_free_entry,
    input  logic    i_free_ready,
    output logic    o_state_valid,
    output page_t   o_state_head,
    output logic    o_state_direct,
    input  logic    i_state_ready,
    // Reclaim's input room, read only by the progress check
    input  logic    i_release_room,
    output logic    o_return_valid,
    output charge_t o_return,
    input  logic    i_return_ready
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int REMOVED_W = 16;

  typedef logic [PAGE_COUNT_W-1:0] page_count_t;

  typedef enum logic [1:0] {
    FLUSH_IDLE = 2'd0,
    FLUSH_HOLD = 2'd1,
    FLUSH_WALK = 2'd2
  } flush_state_e;

  typedef enum logic [1:0] {
    SLOT_TAKE   = 2'd0,
    SLOT_CLEAR  = 2'd1,
    SLOT_SETTLE = 2'd2
  } slot_phase_e;

  typedef struct packed {
    copy_t copy;
    page_t entry;
  } removal_t;

  // Command state
  flush_state_e                  state_r;
  flush_state_e                  state_nxt;
  queue_t                        queue_r;
  logic         [NUM_QUEUES-1:0] mask_r;
  logic                          refused_r;
  logic         [ REMOVED_W-1:0] removed_r;
  logic                          done_r;
  logic                          accept;

  // Walk of the detached list
  page_count_t                   remaining_r;
  page_count_t                   to_issue_r;
  logic                          first_r;
  copy_t                         first_copy_r;
  page_t                         entry_r;
  logic                          next_arrived_r;
  page_t                         walk_entry;
  logic                          need_next;
  logic                          need_copy;
  logic                          issue;
  logic                          read_pending_r;
  page_t                         read_entry_r;

  // Removal FIFO
  removal_t                      fifo_r         [DEPTH];
  logic         [     PTR_W-1:0] rd_ptr_r;
  logic         [     PTR_W-1:0] wr_ptr_r;
  logic         [   COUNT_W-1:0] count_r;
  logic                          push;
  removal_t                      push_item;
  logic                          pop;
  removal_t                      head_item;
  logic                          credit;
  logic                          resources_ok;

  // Slot sequence
  logic                          blocked;
  logic                          slot_mode_r;
  slot_phase_e                   slot_phase_r;

  assign accept   = i_start && (state_r == FLUSH_IDLE);

  // Detach once no head fetch of the queue is in flight, with grants and placements held off
  assign o_detach = (state_r == FLUSH_HOLD) && !i_fetching;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      FLUSH_IDLE: begin
        if (accept) begin
          state_nxt = FLUSH_HOLD;
        end
      end
      FLUSH_HOLD: begin
        if (o_detach) begin
          state_nxt = (i_count == '0) ? FLUSH_IDLE : FLUSH_WALK;
        end
      end
      FLUSH_WALK: begin
        if (pop && (remaining_r == page_count_t'(1))) begin
          state_nxt = FLUSH_IDLE;
        end
      end
      default: state_nxt = FLUSH_IDLE;
    endcase
  end

  // Walk the list: the head copy is cached, every later one is read with its next pointer
  assign walk_entry = first_r ? entry_r : (next_arrived_r ? i_fetched_next : entry_r);
  assign need_next = (to_issue_r > page_count_t'(1));
  assign need_copy = !first_r;
  assign credit = (COUNT_W'(count_r) + COUNT_W'(read_pending_r)) < COUNT_W'(DEPTH);
  assign issue        = (state_r == FLUSH_WALK) && (to_issue_r != '0) && credit &&
      (!need_next || !i_next_busy) && (!need_copy || !i_copy_busy);

  assign o_next_valid = issue && need_next;
  assign o_next_entry = walk_entry;
  assign o_copy_valid = issue && need_copy;
  assign o_copy_entry = walk_entry;

  // Queue the cached head at its issue, a read copy when its payload returns
  always_comb begin
    push      = 1'b0;
    push_item = '{copy: first_copy_r, entry: walk_entry};
    if (read_pending_r) begin
      push      = 1'b1;
      push_item = '{copy: i_fetched_copy, entry: read_entry_r};
    end else if (issue && first_r) begin
      push = 1'b1;
    end
  end

  // Remove the oldest copy when its free, frame-state and return slots are all there
  assign head_item = fifo_r[rd_ptr_r];
  assign o_lookup_copy = head_item.copy;
  assign o_lookup_port = PORT_W'(queue_r >> CLASS_W);
  // Wait for the return slot also for a bound copy, which needs none, so that the record
  // lookup stays off the removal handshake
  assign resources_ok = (count_r != '0) && i_free_ready && i_return_ready;

  assign o_state_valid = resources_ok;
  assign o_state_head = head_item.copy.head;
  assign o_state_direct = !head_item.copy.shared;
  assign pop = resources_ok && i_state_ready;

  assign o_remove = pop;
  assign o_free_valid = pop;
  assign o_free_entry = head_item.entry;
  assign o_return_valid = pop && !i_lookup_bound;
  assign o_return = '{
          queue_id: queue_r,
          src_port: head_item.copy.src_port,
          cells: i_lookup_cells,
          ingress_cells: i_lookup_ingress_cells
      };

  // A walk that could not remove or read a copy takes a slot every third cycle until it
  // ends. A grant uses the frame state one cycle later, the free port two cycles later and
  // the copy read three cycles later, and a dropped copy returns its charges a cycle after
  // it enqueues. Grants are therefore held for the two cycles before the slot, and enqueue
  // state updates for the cycle before and the slot itself. Issues then find both reads
  // free in the cycle before the slot.
  assign blocked = (state_r == FLUSH_WALK) && (((count_r != '0) && !pop) ||
      ((to_issue_r != '0) && credit && !issue));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_mode_r  <= 1'b0;
      slot_phase_r <= SLOT_TAKE;
    end else begin
      if (state_nxt != FLUSH_WALK) begin
        slot_mode_r  <= 1'b0;
        slot_phase_r <= SLOT_TAKE;
      end else if (slot_mode_r) begin
        unique case (slot_phase_r)
          SLOT_CLEAR:  slot_phase_r <= SLOT_SETTLE;
          SLOT_SETTLE: slot_phase_r <= SLOT_TAKE;
          default:     slot_phase_r <= SLOT_CLEAR;
        endcase
      end else if (blocked) begin
        slot_mode_r  <= 1'b1;
        slot_phase_r <= SLOT_CLEAR;
      end
    end
  end

  assign o_grant_stall  = slot_mode_r && (slot_phase_r != SLOT_TAKE);
  assign o_enqueue_hold = slot_mode_r && (slot_phase_r != SLOT_CLEAR);
  assign o_state_first  = slot_mode_r && (slot_phase_r == SLOT_TAKE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= FLUSH_IDLE;
      queue_r        <= '0;
      mask_r         <= '0;
      refused_r      <= 1'b0;
      removed_r      <= '0;
      done_r         <= 1'b0;
      remaining_r    <= '0;
      to_issue_r     <= '0;
      first_r        <= 1'b0;
      next_arrived_r <= 1'b0;
      read_pending_r <= 1'b0;
      rd_ptr_r       <= '0;
      wr_ptr_r       <= '0;
      count_r        <= '0;
    end else begin
      state_r <= state_nxt;
      done_r         <= (o_detach && (i_count == '0)) || ((state_r == FLUSH_WALK) && (state_nxt == FLUSH_IDLE));
      read_pending_r <= issue && need_copy;
      next_arrived_r <= issue && need_next;

      // Take the command, or refuse it while a flush runs
      if (i_start) begin
        refused_r <= (state_r != FLUSH_IDLE);
      end
      if (accept) begin
        queue_r   <= i_start_queue;
        removed_r <= '0;
        for (int queue = 0; queue < NUM_QUEUES; queue++) begin
          mask_r[queue] <= (i_start_queue == QUEUE_W'(queue));
        end
      end
      if (state_nxt == FLUSH_IDLE) begin
        mask_r <= '0;
      end

      // Load the detached list
      if (o_detach) begin
        remaining_r <= i_count;
        to_issue_r  <= i_count;
        first_r     <= 1'b1;
      end else begin
        if (issue) begin
          to_issue_r <= to_issue_r - page_count_t'(1);
          first_r    <= 1'b0;
        end
        if (pop) begin
          remaining_r <= remaining_r - page_count_t'(1);
        end
      end

      // Count the removed copies
      if (pop && (removed_r != '1)) begin
        removed_r <= removed_r + REMOVED_W'(1);
      end

      // Step the FIFO
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + PTR_W'(1);
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + PTR_W'(1);
      end
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Keep the walk entry and the removal data
  always_ff @(posedge i_clk) begin
    if (o_detach) begin
      entry_r      <= i_head_entry;
      first_copy_r <= i_head_copy;
    end else if (!issue && next_arrived_r) begin
      entry_r <= i_fetched_next;
    end else if (issue && need_next) begin
      entry_r <= walk_entry;
    end
    if (issue) begin
      read_entry_r <= walk_entry;
    end
    if (push) begin
      fifo_r[wr_ptr_r] <= push_item;
    end
  end

  assign o_queue      = queue_r;
  assign o_grant_hold = mask_r;
  assign o_place_hold = (state_r == FLUSH_HOLD) ? mask_r : '0;
  assign o_walking    = (state_r == FLUSH_WALK);
  assign o_entries    = (state_r == FLUSH_WALK) ? remaining_r : '0;
  assign o_done       = done_r;
  assign o_status     = {removed_r, 1'b0, 7'(queue_r), 6'b0, refused_r, (state_r != FLUSH_IDLE)};

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_start_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_start |-> int'(i_start_queue) < NUM_QUEUES)
  else $error("%m: flush of a queue outside the build");

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) count_r <= COUNT_W'(DEPTH))
  else $error("%m: removal FIFO overflow");

  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !(read_pending_r && issue && first_r))
  else $error("%m: two removals queued in one cycle");

  a_issue_within_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (state_r == FLUSH_WALK) |-> to_issue_r <= remaining_r)
  else $error("%m: more reads issued than copies detached");

  a_pop_within_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) pop |-> (state_r == FLUSH_WALK) &&
      (remaining_r != '0))
  else $error("%m: removal outside a flush");

  a_reads_in_free_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    !(o_next_valid && i_next_busy) && !(o_copy_valid && i_copy_busy))
  else $error("%m: flush read over a head fetch");

  a_hold_during_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (state_r != FLUSH_IDLE) |-> (mask_r == (NUM_QUEUES'(1) << queue_r)))
  else $error("%m: grant hold off the flushed queue");

  // Progress bound: a flush of n copies ends within 4 n + 32 cycles of its detach, not counting cycles
  // in which reclaim cannot take another released frame
  localparam int BOUND_W = PAGE_COUNT_W + 3;

  logic [BOUND_W-1:0] bound_limit_r;
  logic [BOUND_W-1:0] bound_elapsed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_limit_r   <= '0;
      bound_elapsed_r <= '0;
    end else if (o_detach) begin
      bound_limit_r   <= (BOUND_W'(i_count) << 2) + BOUND_W'(32);
      bound_elapsed_r <= BOUND_W'(1);
    end else if (state_r == FLUSH_WALK && i_release_room) begin
      bound_elapsed_r <= bound_elapsed_r + BOUND_W'(1);
    end
  end

  a_progress_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (state_r == FLUSH_WALK) |-> bound_elapsed_r < bound_limit_r)
  else
    $error(
        "%m: flush of %0d copies still running %0d cycles after its detach",
        (bound_limit_r - BOUND_W'(32)) >> 2,
        bound_elapsed_r
    );

  // Count the edges since reset up to the longest look-back below. The checks that look back wait
  // for it, so that none of them compares a value from before a reset.
  logic look_back_on;

  ism_look_back #(
      .DEPTH(2)
  ) u_look_back (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (look_back_on)
  );

  a_slot_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on) o_state_first |-> $past(
      o_grant_stall, 1
  ) && $past(
      o_grant_stall, 2
  ) && $past(
      o_enqueue_hold, 1
  ))
  else $error("%m: flush slot without the grants before it held");

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) done_r |-> (state_r == FLUSH_IDLE))
  else $error("%m: flush done while still busy");
`endif

endmodule
