// Write pipeline page allocation

module ism_write_alloc
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_epoch,

    // Admitted cells
    input  logic                        i_admit_valid,
    output logic                        o_admit_ready,
    input  port_t                       i_admit_port,
    input  cell_data_t                  i_admit_data,
    input  cell_info_t                  i_admit_info,
    input  port_map_t                   i_admit_copies,
    input  port_map_t                   i_admit_refused,
    input  cell_count_t [NUM_PORTS-1:0] i_admit_ingress_cells,
    input  port_map_t                   i_admit_held,
    input  logic                        i_admit_speed_ok,

    // Page allocation
    input  logic   [NUM_BANKS-1:0]                    i_alloc_available,
    input  logic   [NUM_BANKS-1:0][CACHE_LEVEL_W-1:0] i_alloc_level,
    input  index_t [NUM_BANKS-1:0]                    i_alloc_index,
    output logic                                      o_alloc_valid,
    output bank_t                                     o_alloc_bank,
    output logic                                      o_alloc_epoch,
    output logic                                      o_alloc_stall,
    output logic                                      o_alloc_wake,

    // Data writes
    input  logic       [NUM_BANKS-1:0] i_bank_write_ready,
    input  logic       [NUM_BANKS-1:0] i_bank_write_asleep,
    output logic                       o_bank_write_valid,
    output page_t                      o_bank_write_page,
    output cell_data_t                 o_bank_write_data,

    // Chain link writes
    output logic                  o_chain_valid,
    output page_t                 o_chain_page,
    output page_t                 o_chain_next,
    output port_t                 o_chain_tag,
    input  logic  [NUM_BANKS-1:0] i_chain_ready,

    // Frame context of the cell's port, with this cycle's update applied
    output port_t       o_lookup_port,
    input  logic        i_lookup_drop,
    input  logic        i_lookup_ct,
    input  logic        i_lookup_writer_active,
    input  page_t       i_lookup_head,
    input  page_t       i_lookup_prev,
    input  cell_count_t i_lookup_placed,
    input  logic        i_lookup_epoch,

    // Context update, one cycle after the cell
    output logic                        o_update_valid,
    output port_t                       o_update_port,
    output page_t                       o_update_page,
    output logic                        o_update_place,
    output logic                        o_update_first,
    output logic                        o_update_last,
    output logic                        o_update_bad,
    output logic                        o_update_empty,
    output logic                        o_update_ct_start,
    output logic                        o_update_ct_end,
    output length_t                     o_update_length,
    output port_map_t                   o_update_copies,
    output port_map_t                   o_update_refused,
    output cell_count_t [NUM_PORTS-1:0] o_update_ingress_cells,
    output port_map_t                   o_update_held,
    output logic                        o_update_epoch,

    // Ended frames
    output logic   o_end_valid,
    output frame_t o_end_frame,
    input  logic   i_hold_room,

    // Discarded chains to reclaim
    output logic     o_discard_valid,
    output release_t o_discard,
    input  logic     i_discard_ready
);

  localparam int SLOT_DEPTH = 2;
  localparam int SLOT_PTR_W = $clog2(SLOT_DEPTH);
  localparam int SLOT_COUNT_W = $clog2(SLOT_DEPTH + 1);

  typedef logic [SLOT_PTR_W-1:0] slot_ptr_t;
  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;

  // Cell waiting for a page
  typedef struct packed {
    port_t                       port;
    cell_info_t                  info;
    port_map_t                   copies;
    port_map_t                   refused;
    cell_count_t [NUM_PORTS-1:0] ingress_cells;
    port_map_t                   held;
    logic                        speed_ok;
  } slot_t;

  // Allocation slots
  slot_t                                      slot_r            [SLOT_DEPTH];
  cell_data_t                                 slot_data_r       [SLOT_DEPTH];
  slot_ptr_t                                  slot_write_r;
  slot_ptr_t                                  slot_write_nxt;
  slot_ptr_t                                  slot_read_r;
  slot_ptr_t                                  slot_read_nxt;
  slot_count_t                                slot_count_r;
  slot_count_t                                slot_count_nxt;
  logic                                       admit_advance;
  slot_t                                      admit_slot;

  // Bank choice
  logic        [NUM_BANKS-1:0][NUM_BANKS-1:0] rank_r;
  logic        [NUM_BANKS-1:0][NUM_BANKS-1:0] rank_nxt;
  logic        [NUM_BANKS-1:0]                bank_eligible;
  logic        [NUM_BANKS-1:0]                bank_winner;
  logic                                       bank_any;
  logic                                       bank_wake;
  bank_t                                      winner_bank;
  index_t                                     winner_index;
  page_t                                      new_page;

  // Cell at the allocation stage
  logic                                       cell_valid;
  slot_t                                      slot;
  port_t                                      cell_port;
  logic                                       cell_first;
  logic                                       cell_last;
  logic                                       cell_epoch;
  logic                                       cell_bad;
  logic                                       cell_empty;
  logic                                       cell_refused_out;
  logic                                       cell_ends_chain;
  logic                                       cell_place;
  logic                                       cell_chain;
  logic                                       cell_abort;
  logic                                       cell_cut_through;
  logic                                       cell_writer_wait;
  logic                                       cell_ct_end;
  logic                                       cell_sf_end;
  logic                                       cell_discard;
  logic                                       cell_enqueue;
  logic                                       cell_need_hold;
  logic                                       cell_room;
  logic                                       chain_ok;
  logic                                       cell_fire;

  // Frame end stage and discard output
  logic                                       end_valid_r;
  frame_t                                     end_frame_r;
  frame_t                                     end_frame_nxt;
  logic                                       discard_valid_r;
  logic                                       discard_valid_nxt;
  release_t                                   discard_r;

  // Write the admitted cell into a slot
  assign admit_advance = i_admit_valid && o_admit_ready;
  assign o_admit_ready = (slot_count_r != SLOT_COUNT_W'(SLOT_DEPTH));

  // Two slots let the upstream stages move on registered state alone
  assign cell_valid    = (slot_count_r != '0);
  assign slot          = slot_r[slot_read_r];
  assign cell_port     = slot.port;
  assign o_lookup_port = cell_port;

  always_comb begin
    slot_write_nxt = slot_write_r;
    slot_read_nxt  = slot_read_r;
    if (admit_advance) begin
      slot_write_nxt = slot_write_r + SLOT_PTR_W'(1);
    end
    if (cell_fire) begin
      slot_read_nxt = slot_read_r + SLOT_PTR_W'(1);
    end
    slot_count_nxt = slot_count_r + SLOT_COUNT_W'(admit_advance) - SLOT_COUNT_W'(cell_fire);
  end

  // Gather the admitted cell
  always_comb begin
    admit_slot.port          = i_admit_port;
    admit_slot.info          = i_admit_info;
    admit_slot.copies        = i_admit_copies;
    admit_slot.refused       = i_admit_refused;
    admit_slot.ingress_cells = i_admit_ingress_cells;
    admit_slot.held          = i_admit_held;
    admit_slot.speed_ok      = i_admit_speed_ok;
  end

  // Write the slot as one word. Field writes at a run-time index elaborate with unknown
  // values in the fields they leave out.
  always_ff @(posedge i_clk) begin
    if (admit_advance) begin
      slot_r[slot_write_r]      <= admit_slot;
      slot_data_r[slot_write_r] <= i_admit_data;
    end
  end

  // Rank banks on last cycle's cache levels, fullest first, so that only the
  // live ready and available bits sit on the path to the write
  always_comb begin
    for (int first = 0; first < NUM_BANKS; first++) begin
      for (int second = 0; second < NUM_BANKS; second++) begin
        if (first == second) begin
          rank_nxt[first][second] = 1'b1;
        end else if (first < second) begin
          rank_nxt[first][second] = i_alloc_level[first] >= i_alloc_level[second];
        end else begin
          rank_nxt[first][second] = i_alloc_level[first] > i_alloc_level[second];
        end
      end
    end
  end

  // Rank a bank that waits only for its light-sleep wake with the ready ones, and wait for it
  // when it ranks first. Taking the next ready bank instead would leave the fuller cache idle and
  // send its frees to the free list.
  assign bank_eligible = i_alloc_available & (i_bank_write_ready | i_bank_write_asleep);
  assign bank_any      = ((bank_winner & i_bank_write_ready) != '0);
  assign bank_wake     = ((bank_winner & ~i_bank_write_ready) != '0);

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_winner[bank] = bank_eligible[bank] && ((rank_r[bank] | ~bank_eligible) == '1);
    end
  end

  always_comb begin
    winner_bank  = '0;
    winner_index = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_winner[bank]) begin
        winner_bank  = winner_bank | BANK_W'(bank);
        winner_index = winner_index | i_alloc_index[bank];
      end
    end
  end

  assign new_page = {winner_bank, winner_index};

  // Classify the cell
  assign cell_first = slot.info.first;
  assign cell_last = slot.info.last;
  assign cell_bad = slot.info.bad;
  assign cell_empty = cell_first && (slot.copies == '0);

  // Give every page the epoch of its frame's head page, which can be older than the current
  // one when the epoch flips while the frame is written
  assign cell_epoch = cell_first ? i_epoch : i_lookup_epoch;

  // A later cell refused for every copy left ends the stored part of its frame
  assign cell_refused_out = !cell_first && !cell_bad && !i_lookup_drop && (slot.copies == '0);
  assign cell_place = !cell_bad && !cell_empty && !cell_refused_out && (cell_first || !i_lookup_drop);
  assign cell_chain = cell_place && !cell_first;
  assign cell_abort = (cell_bad || cell_refused_out) && !cell_first && !i_lookup_drop;
  assign cell_cut_through = cell_place && cell_first && !cell_last && slot.info.user.cut_through
      && slot.speed_ok;

  // A cut-through frame waits for the port's previous writer end, which the pick
  // mask misses when the previous frame's head was still in flight
  assign cell_writer_wait = cell_cut_through && i_lookup_writer_active;
  assign cell_ct_end = !cell_first && i_lookup_ct && cell_last;
  assign cell_sf_end = cell_place && cell_last && (cell_first || !i_lookup_ct);
  assign cell_discard = cell_abort && !i_lookup_ct;
  assign cell_enqueue = cell_cut_through || cell_sf_end;

  // Reserve downstream room from registered state only
  assign cell_need_hold = cell_place && (cell_last || (cell_first && slot.info.user.cut_through));
  assign cell_ends_chain = cell_bad || (!cell_first && (slot.copies == '0));
  assign cell_room = (!cell_need_hold || i_hold_room) && (!cell_ends_chain || !discard_valid_r);

  // Check the link bank of the previous page with the data bank
  assign chain_ok = cell_first || i_chain_ready[page_bank(i_lookup_prev)];
  assign cell_fire = cell_valid && cell_room && !cell_writer_wait
      && (!cell_place || (bank_any && chain_ok));

  assign o_alloc_valid = cell_fire && cell_place;
  assign o_alloc_bank = winner_bank;
  // Keep the epoch input off the outputs. The audit marks a frame's first page with its own
  // epoch, so this output counts for chained pages only.
  assign o_alloc_epoch = i_lookup_epoch;
  assign o_alloc_stall = cell_valid && cell_place && !bank_any;
  assign o_alloc_wake = cell_valid && cell_place && bank_wake;

  assign o_bank_write_valid = cell_fire && cell_place;
  assign o_bank_write_page = new_page;
  assign o_bank_write_data = slot_data_r[slot_read_r];

  assign o_chain_valid = cell_fire && cell_chain;
  assign o_chain_page = i_lookup_prev;
  assign o_chain_next = new_page;
  assign o_chain_tag = cell_port;

  // Apply a placed cell to its port's context one cycle later, so the late fire
  // signal drives only the outputs and this stage. Lookups at the allocation stage
  // take the next-state values, which already hold that update.
  always_ff @(posedge i_clk) begin
    o_update_port          <= cell_port;
    o_update_page          <= new_page;
    o_update_place         <= cell_place;
    o_update_first         <= cell_first;
    o_update_last          <= cell_last;
    o_update_bad           <= cell_bad;
    o_update_empty         <= cell_empty || cell_refused_out;
    o_update_ct_start      <= cell_cut_through;
    o_update_ct_end        <= cell_ct_end;
    o_update_length        <= slot.info.length;
    o_update_copies        <= slot.copies;
    o_update_refused       <= slot.refused;
    o_update_ingress_cells <= slot.ingress_cells;
    o_update_held          <= slot.held;
    o_update_epoch         <= i_epoch;
  end

  // Build the frame end record
  always_comb begin
    end_frame_nxt             = '0;
    end_frame_nxt.head        = cell_first ? new_page : i_lookup_head;
    end_frame_nxt.length      = cell_cut_through ? '0 : slot.info.length;
    end_frame_nxt.stream      = slot.info.user.stream;
    end_frame_nxt.class_id    = slot.info.user.class_id;
    end_frame_nxt.color       = slot.info.user.color;
    end_frame_nxt.src_port    = cell_port;
    end_frame_nxt.port_map    = slot.copies;
    end_frame_nxt.cut_through = cell_cut_through;
    end_frame_nxt.epoch       = cell_epoch;
    for (int dest = 0; dest < NUM_PORTS; dest++) begin
      end_frame_nxt.ingress_cells[dest] = slot.copies[dest] ? slot.ingress_cells[dest] : '0;
    end
  end

  // Load the frame end stage every cycle, as its valid bit alone says whether it holds a frame,
  // and keep the late fire signal off the data enables
  always_ff @(posedge i_clk) begin
    end_frame_r <= end_frame_nxt;
    if (!discard_valid_r) begin
      discard_r.head      <= i_lookup_head;
      discard_r.cells     <= i_lookup_placed;
      discard_r.head_only <= 1'b0;
    end
  end

  assign o_end_valid = end_valid_r;
  assign o_end_frame = end_frame_r;

  assign discard_valid_nxt = (cell_fire && cell_discard) || (discard_valid_r && !i_discard_ready);
  assign o_discard_valid = discard_valid_r;
  assign o_discard = discard_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_write_r    <= '0;
      slot_read_r     <= '0;
      slot_count_r    <= '0;
      o_update_valid  <= 1'b0;
      end_valid_r     <= 1'b0;
      discard_valid_r <= 1'b0;
      for (int first = 0; first < NUM_BANKS; first++) begin
        for (int second = 0; second < NUM_BANKS; second++) begin
          rank_r[first][second] <= (first <= second);
        end
      end
    end else begin
      slot_write_r    <= slot_write_nxt;
      slot_read_r     <= slot_read_nxt;
      slot_count_r    <= slot_count_nxt;
      o_update_valid  <= cell_fire;
      end_valid_r     <= cell_fire && cell_enqueue;
      discard_valid_r <= discard_valid_nxt;
      rank_r          <= rank_nxt;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(
      bank_winner
  ) && ((bank_eligible != '0) == (bank_winner != '0)) && !(bank_any && bank_wake))
  else $error("%m: bank choice is not one-hot");

  a_alloc_is_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (o_alloc_valid == o_bank_write_valid) && (!o_alloc_valid || (page_bank(
      o_bank_write_page
  ) == o_alloc_bank)))
  else $error("%m: allocation and data write disagree");

  a_write_bank_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_bank_write_valid |-> i_alloc_available[o_alloc_bank] && i_bank_write_ready[o_alloc_bank])
  else $error("%m: write to a bank that is not available and ready");

  a_write_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_bank_write_valid |-> page_index(
      o_bank_write_page
  ) == i_alloc_index[o_alloc_bank])
  else $error("%m: written page is not the popped cache head");

  a_chain_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_chain_valid |-> i_chain_ready[page_bank(
      o_chain_page
  )])
  else $error("%m: chain write without link room");

  a_chain_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_chain_valid |-> o_bank_write_valid && (o_chain_next == o_bank_write_page))
  else $error("%m: chain write without its data write");

  a_discard_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_discard_valid && !i_discard_ready |=> o_discard_valid && $stable(
      o_discard
  ))
  else $error("%m: discard changed before it was taken");

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    slot_count_r <= SLOT_COUNT_W'(SLOT_DEPTH))
  else $error("%m: allocation slot count out of range");

  a_discard_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    cell_fire && cell_discard |-> !discard_valid_r)
  else $error("%m: discard overwritten");

  a_cell_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    cell_valid && cell_first |-> !i_lookup_drop && !i_lookup_ct)
  else $error("%m: first cell inside an open frame");

  // Corner cases reached
  c_writer_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) cell_valid && cell_writer_wait);

  c_hold_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    cell_valid && cell_need_hold && !i_hold_room);

  c_chain_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    cell_valid && cell_place && bank_any && !chain_ok);

  c_cut_through_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) cell_fire && cell_ct_end && cell_bad);

  c_discard :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) cell_fire && cell_discard);

  c_refused_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) cell_fire && cell_refused_out);

  c_empty_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) cell_fire && cell_empty && !cell_last);
`endif

endmodule
