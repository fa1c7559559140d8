// Chain reclaim

module ism_reclaim
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Released frames and discarded chains
    input  logic     i_release_valid,
    input  release_t i_release,
    output logic     o_release_ready,
    input  logic     i_discard_valid,
    input  release_t i_discard,
    output logic     o_discard_ready,

    // Link reads
    output logic  o_link_valid,
    output page_t o_link_page,
    input  logic  i_link_ready,
    input  logic  i_link_rvalid,
    input  page_t i_link_next,
    input  logic  i_link_uncorrectable,

    // Frees
    output logic  o_free_valid,
    output page_t o_free_page,
    output logic  o_free_head,
    input  logic  i_free_ready,

    // Status, with the pages an uncorrectable link leaves to the sweep
    output logic        o_busy,
    output logic        o_pending,
    output logic        o_uncorrectable,
    output cell_count_t o_left_pages
);

  localparam int NUM_WALKS = 4;
  localparam int WALK_ID_W = $clog2(NUM_WALKS);
  localparam int FREE_DEPTH = 8;
  localparam int FREE_PTR_W = $clog2(FREE_DEPTH);
  localparam int FREE_COUNT_W = $clog2(FREE_DEPTH + 1);
  localparam int FLIGHT_W = $clog2(NUM_WALKS + 1);
  localparam int BOOK_W = FREE_COUNT_W + 1;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_READ,
    WALK_LAST,
    WALK_HEAD
  } walk_state_e;

  typedef logic [NUM_WALKS-1:0] walk_mask_t;
  typedef logic [WALK_ID_W-1:0] walk_id_t;
  typedef logic [FREE_PTR_W-1:0] free_ptr_t;

  function automatic walk_mask_t lowest_bit(walk_mask_t mask);
    return mask & (~mask + walk_mask_t'(1));
  endfunction

  function automatic walk_id_t walk_id(walk_mask_t onehot);
    walk_id_t id;
    id = '0;
    for (int walk = 0; walk < NUM_WALKS; walk++) begin
      id |= onehot[walk] ? walk_id_t'(walk) : '0;
    end
    return id;
  endfunction

  function automatic free_ptr_t free_step(free_ptr_t ptr);
    return (ptr == free_ptr_t'(FREE_DEPTH - 1)) ? '0 : ptr + free_ptr_t'(1);
  endfunction

  // Walk contexts
  walk_state_e [   NUM_WALKS-1:0] state_r;
  walk_state_e [   NUM_WALKS-1:0] state_nxt;
  logic        [   NUM_WALKS-1:0] waiting_r;
  logic        [   NUM_WALKS-1:0] waiting_nxt;
  page_t       [   NUM_WALKS-1:0] head_r;
  page_t       [   NUM_WALKS-1:0] head_nxt;
  page_t       [   NUM_WALKS-1:0] current_r;
  page_t       [   NUM_WALKS-1:0] current_nxt;
  cell_count_t [   NUM_WALKS-1:0] left_r;
  cell_count_t [   NUM_WALKS-1:0] left_nxt;
  logic        [   NUM_WALKS-1:0] at_head_r;
  logic        [   NUM_WALKS-1:0] at_head_nxt;

  // Input turn between releases and discards
  logic                           take_discard_r;
  logic                           take_discard_nxt;

  // Read arbitration and reads in flight
  walk_mask_t                     read_mask_r;
  walk_mask_t                     read_mask_nxt;
  walk_id_t    [   NUM_WALKS-1:0] flight_walk_r;
  walk_id_t    [   NUM_WALKS-1:0] flight_walk_nxt;
  logic        [    FLIGHT_W-1:0] flight_count_r;
  logic        [    FLIGHT_W-1:0] flight_count_nxt;

  // Free FIFO
  page_t       [  FREE_DEPTH-1:0] free_fifo_r;
  page_t       [  FREE_DEPTH-1:0] free_fifo_nxt;
  logic        [  FREE_DEPTH-1:0] free_head_r;
  logic        [  FREE_DEPTH-1:0] free_head_nxt;
  free_ptr_t                      free_read_r;
  free_ptr_t                      free_read_nxt;
  free_ptr_t                      free_write_r;
  free_ptr_t                      free_write_nxt;
  logic        [FREE_COUNT_W-1:0] free_count_r;
  logic        [FREE_COUNT_W-1:0] free_count_nxt;

  logic                           uncorrectable_r;
  cell_count_t                    left_pages_r;

  // Decisions
  walk_mask_t                     idle;
  walk_mask_t                     wants_read;
  walk_mask_t                     wants_end;
  walk_mask_t                     new_slot;
  walk_mask_t                     read_high;
  walk_mask_t                     read_grant;
  walk_mask_t                     read_offer;
  walk_mask_t                     read_take;
  walk_mask_t                     response_walk;
  walk_mask_t                     end_grant;
  walk_id_t                       read_id;
  walk_id_t                       end_id;
  walk_id_t                       response_id;
  logic                           intake;
  release_t                       intake_frame;
  logic                           read_accept;
  logic                           response;
  logic                           response_put;
  logic                           end_put;
  logic                           end_head;
  page_t                          end_page;
  logic                           free_pop;
  logic        [      BOOK_W-1:0] booked;
  logic                           read_room;
  logic                           end_room;

  always_comb begin
    for (int walk = 0; walk < NUM_WALKS; walk++) begin
      idle[walk] = (state_r[walk] == WALK_IDLE);
      wants_read[walk] = (state_r[walk] == WALK_READ) && !waiting_r[walk];
      wants_end[walk] = (state_r[walk] == WALK_LAST) || (state_r[walk] == WALK_HEAD);
    end
  end

  // Take one new chain per cycle, turning between the two inputs
  assign new_slot = lowest_bit(idle);
  assign o_release_ready = (idle != '0) && (!i_discard_valid || !take_discard_r);
  assign o_discard_ready = (idle != '0) && (!i_release_valid || take_discard_r);
  assign intake = (i_release_valid && o_release_ready) || (i_discard_valid && o_discard_ready);
  assign intake_frame = (i_discard_valid && o_discard_ready) ? i_discard : i_release;

  always_comb begin
    take_discard_nxt = take_discard_r;
    if (i_release_valid && o_release_ready) begin
      take_discard_nxt = 1'b1;
    end else if (i_discard_valid && o_discard_ready) begin
      take_discard_nxt = 1'b0;
    end
  end

  // Every read in flight can put one page into the free FIFO, so reserve room for it
  assign booked = BOOK_W'(free_count_r) + BOOK_W'(flight_count_r);
  assign read_room = (booked + BOOK_W'(2) <= BOOK_W'(FREE_DEPTH));
  assign end_room = (booked + BOOK_W'(1) <= BOOK_W'(FREE_DEPTH));

  // Round robin over walks waiting to read
  assign read_high = wants_read & read_mask_r;
  assign read_grant = lowest_bit((read_high != '0) ? read_high : wants_read);
  assign read_id = walk_id(read_grant);
  assign o_link_valid = (wants_read != '0) && read_room;
  assign o_link_page = current_r[read_id];
  assign read_accept = o_link_valid && i_link_ready;

  always_comb begin
    read_mask_nxt = read_mask_r;
    if (read_accept) begin
      read_mask_nxt = ~((read_grant << 1) - walk_mask_t'(1));
    end
  end

  // Response for the oldest read. The link answers in order, after a wait in its input slot.
  assign response = i_link_rvalid;
  assign response_id = flight_walk_r[0];
  assign response_put = response && !at_head_r[response_id];

  always_comb begin
    flight_walk_nxt = flight_walk_r;
    if (response) begin
      for (int entry = 0; entry < NUM_WALKS - 1; entry++) begin
        flight_walk_nxt[entry] = flight_walk_r[entry+1];
      end
    end
    if (read_accept) begin
      flight_walk_nxt[WALK_ID_W'(flight_count_r-FLIGHT_W'(response))] = read_id;
    end
    flight_count_nxt = flight_count_r + FLIGHT_W'(read_accept) - FLIGHT_W'(response);
  end

  // Last page and head, one walk per cycle
  assign end_grant = end_room ? lowest_bit(wants_end) : '0;
  assign end_id = walk_id(end_grant);
  assign end_put = (end_grant != '0);
  assign end_page = (state_r[end_id] == WALK_LAST) ? current_r[end_id] : head_r[end_id];
  assign end_head = (state_r[end_id] != WALK_LAST);

  // Walk state
  always_comb begin
    state_nxt = state_r;
    head_nxt = head_r;
    current_nxt = current_r;
    left_nxt = left_r;
    at_head_nxt = at_head_r;

    // Start a chain; a single page or a lone head goes straight to the head free
    if (intake) begin
      head_nxt[walk_id(new_slot)] = intake_frame.head;
      current_nxt[walk_id(new_slot)] = intake_frame.head;
      left_nxt[walk_id(new_slot)] = intake_frame.cells - cell_count_t'(1);
      at_head_nxt[walk_id(new_slot)] = 1'b1;
      if (intake_frame.head_only || intake_frame.cells <= cell_count_t'(1)) begin
        state_nxt[walk_id(new_slot)] = WALK_HEAD;
      end else begin
        state_nxt[walk_id(new_slot)] = WALK_READ;
      end
    end

    // Step along the chain; an uncorrectable pointer ends the walk at the head
    if (response) begin
      at_head_nxt[response_id] = 1'b0;
      current_nxt[response_id] = i_link_next;
      left_nxt[response_id] = left_r[response_id] - cell_count_t'(1);
      if (i_link_uncorrectable) begin
        state_nxt[response_id] = WALK_HEAD;
      end else if (left_r[response_id] == cell_count_t'(1)) begin
        state_nxt[response_id] = WALK_LAST;
      end else begin
        state_nxt[response_id] = WALK_READ;
      end
    end

    if (end_put) begin
      state_nxt[end_id] = (state_r[end_id] == WALK_LAST) ? WALK_HEAD : WALK_IDLE;
    end
  end

  // Mark the walk whose read is taken in a flag of its own, so that the link's ready meets one gate
  // before its register. The walk keeps its read state until the response.
  assign read_offer = o_link_valid ? read_grant : '0;
  assign read_take = i_link_ready ? read_offer : '0;
  assign response_walk = response ? (walk_mask_t'(1) << response_id) : '0;
  assign waiting_nxt = read_take | (waiting_r & ~response_walk);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
    end else begin
      waiting_r <= waiting_nxt;
    end
  end

  // Free FIFO, taking a walked page and an end page in one cycle
  assign free_pop = o_free_valid && i_free_ready;

  always_comb begin
    free_fifo_nxt  = free_fifo_r;
    free_head_nxt  = free_head_r;
    free_write_nxt = free_write_r;
    if (response_put) begin
      free_fifo_nxt[free_write_r] = current_r[response_id];
      free_head_nxt[free_write_r] = 1'b0;
    end
    if (end_put) begin
      free_fifo_nxt[response_put?free_step(free_write_r) : free_write_r] = end_page;
      free_head_nxt[response_put?free_step(free_write_r) : free_write_r] = end_head;
    end
    if (response_put && end_put) begin
      free_write_nxt = free_step(free_step(free_write_r));
    end else if (response_put || end_put) begin
      free_write_nxt = free_step(free_write_r);
    end
    free_read_nxt = free_pop ? free_step(free_read_r) : free_read_r;
    free_count_nxt = free_count_r + FREE_COUNT_W'(response_put) + FREE_COUNT_W'(end_put) -
        FREE_COUNT_W'(free_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {NUM_WALKS{WALK_IDLE}};
      take_discard_r <= 1'b0;
      read_mask_r <= '0;
      flight_count_r <= '0;
      free_read_r <= '0;
      free_write_r <= '0;
      free_count_r <= '0;
      uncorrectable_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      take_discard_r <= take_discard_nxt;
      read_mask_r <= read_mask_nxt;
      flight_count_r <= flight_count_nxt;
      free_read_r <= free_read_nxt;
      free_write_r <= free_write_nxt;
      free_count_r <= free_count_nxt;
      uncorrectable_r <= response && i_link_uncorrectable;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    current_r <= current_nxt;
    left_r <= left_nxt;
    at_head_r <= at_head_nxt;
    flight_walk_r <= flight_walk_nxt;
    free_fifo_r <= free_fifo_nxt;
    free_head_r <= free_head_nxt;
    left_pages_r <= left_r[response_id];
  end

  assign o_free_valid = (free_count_r != '0);
  assign o_free_page = free_fifo_r[free_read_r];
  assign o_free_head = free_head_r[free_read_r];
  assign o_busy = (idle != '1) || (free_count_r != '0);
  assign o_uncorrectable = uncorrectable_r;
  assign o_left_pages = left_pages_r;

  // Raise pending a cycle ahead of any link read, as a chain waiting at the input can start one
  // in the next cycle. The link wakes its banks on it.
  assign o_pending = o_busy || i_release_valid || i_discard_valid;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_link_rvalid |-> flight_count_r != '0)
  else $error("%m: link response without a read in flight");

  a_response_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      response |-> waiting_r[response_id] && (state_r[response_id] == WALK_READ))
  else $error("%m: link response for a walk that is not waiting");

  a_free_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) booked <= BOOK_W'(FREE_DEPTH))
  else $error("%m: free FIFO booked past its depth");

  a_free_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_free_valid && !i_free_ready |=> o_free_valid && $stable(
      o_free_page
  ))
  else $error("%m: free request dropped or changed before it was taken");

  a_flight_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      flight_count_r <= FLIGHT_W'(NUM_WALKS))
  else $error("%m: reads in flight miscounted");

  // Count one edge since reset, the longest look-back below. The checks that look back wait
  // for it, so that none of them compares a value from before a reset.
  logic look_back_on;

  ism_look_back u_look_back (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (look_back_on)
  );

  a_pending_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on) o_link_valid |-> $past(
      o_pending
  ))
  else $error("%m: link read without pending raised in the cycle before");

  a_waiting_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) FLIGHT_W'($countones(
      waiting_r
  )) == flight_count_r)
  else $error("%m: waiting walks off the reads in flight");

  a_one_intake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !(i_release_valid && o_release_ready && i_discard_valid && o_discard_ready))
  else $error("%m: two chains taken in one cycle");
`endif

endmodule
