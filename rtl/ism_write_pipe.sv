// Write pipeline

module ism_write_pipe
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the port speeds matter to the writer
    input settings_t i_settings,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_epoch,

    // Cells from the ingress ports
    input  logic       [NUM_PORTS-1:0] i_cell_valid,
    output logic       [NUM_PORTS-1:0] o_cell_ready,
    input  cell_data_t [NUM_PORTS-1:0] i_cell_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // Cell byte counts and the error bit are not needed past the ingress
    input  cell_info_t [NUM_PORTS-1:0] i_cell_info,
    /* verilator lint_on UNUSEDSIGNAL */

    // Page allocation
    input  logic   [NUM_BANKS-1:0]                    i_alloc_available,
    input  logic   [NUM_BANKS-1:0][CACHE_LEVEL_W-1:0] i_alloc_level,
    input  index_t [NUM_BANKS-1:0]                    i_alloc_index,
    output logic                                      o_alloc_valid,
    output bank_t                                     o_alloc_bank,
    output logic                                      o_alloc_stall,

    // Data writes
    input  logic       [NUM_BANKS-1:0] i_bank_write_ready,
    output logic                       o_bank_write_valid,
    output page_t                      o_bank_write_page,
    output cell_data_t                 o_bank_write_data,

    // Chain link writes
    output logic                  o_chain_valid,
    output page_t                 o_chain_page,
    output page_t                 o_chain_next,
    output port_t                 o_chain_tag,
    input  logic  [NUM_BANKS-1:0] i_chain_ready,
    input  logic                  i_chain_done,
    input  port_t                 i_chain_done_tag,

    // Frames to the queue unit
    output logic   o_enqueue_valid,
    output frame_t o_enqueue_frame,
    input  logic   i_enqueue_ready,

    // Cut-through writers
    output writer_state_t [NUM_PORTS-1:0] o_writer_state,
    output logic                          o_writer_end_valid,
    output writer_end_t                   o_writer_end,
    input  logic                          i_writer_end_ready,

    // Discarded chains to reclaim
    output logic     o_discard_valid,
    output release_t o_discard,
    input  logic     i_discard_ready
);

  localparam int SLOT_DEPTH = 2;
  localparam int SLOT_PTR_W = $clog2(SLOT_DEPTH);
  localparam int SLOT_COUNT_W = $clog2(SLOT_DEPTH + 1);
  localparam int HOLD_DEPTH = 4;
  localparam int HOLD_INDEX_W = $clog2(HOLD_DEPTH);
  localparam int HOLD_COUNT_W = $clog2(HOLD_DEPTH + 1);
  localparam int PENDING_W = 8;
  localparam int CELL_SHIFT = $clog2(CELL_BYTES);

  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [SLOT_PTR_W-1:0] slot_ptr_t;
  typedef logic [SLOT_COUNT_W-1:0] slot_count_t;
  typedef logic [HOLD_INDEX_W-1:0] hold_index_t;
  typedef logic [HOLD_COUNT_W-1:0] hold_count_t;

  // Cell waiting for a page
  typedef struct packed {
    port_t      port;
    cell_info_t info;
    port_map_t  copies;
    logic       speed_ok;
  } slot_t;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  // Pick
  logic        [ NUM_PORTS-1:0]                rr_mask_r;
  logic        [ NUM_PORTS-1:0]                rr_mask_nxt;
  logic        [ NUM_PORTS-1:0]                port_wait_r;
  logic        [ NUM_PORTS-1:0]                port_wait_nxt;
  logic        [ NUM_PORTS-1:0]                port_writer_busy;
  logic        [ NUM_PORTS-1:0]                pick_request;
  logic        [ NUM_PORTS-1:0]                pick_upper;
  logic        [ NUM_PORTS-1:0]                pick_grant;
  logic                                        pick_any;
  logic                                        pick_enable;
  port_t                                       pick_port;

  // Admission slot
  logic                                        admit_valid_r;
  logic                                        admit_valid_nxt;
  port_t                                       admit_port_r;
  cell_data_t                                  admit_data_r;
  cell_info_t                                  admit_info_r;
  logic                                        admit_advance;
  port_map_t                                   admit_copies;
  logic                                        admit_speed_ok;
  logic        [ NUM_PORTS-1:0][NUM_PORTS-1:0] speed_ok_r;
  logic        [ NUM_PORTS-1:0][NUM_PORTS-1:0] speed_ok_nxt;

  // Allocation slots
  slot_t                                       slot_r              [SLOT_DEPTH];
  cell_data_t                                  slot_data_r         [SLOT_DEPTH];
  slot_ptr_t                                   slot_write_r;
  slot_ptr_t                                   slot_write_nxt;
  slot_ptr_t                                   slot_read_r;
  slot_ptr_t                                   slot_read_nxt;
  slot_count_t                                 slot_count_r;
  slot_count_t                                 slot_count_nxt;

  // Bank choice
  logic        [ NUM_BANKS-1:0][NUM_BANKS-1:0] rank_r;
  logic        [ NUM_BANKS-1:0][NUM_BANKS-1:0] rank_nxt;
  logic        [ NUM_BANKS-1:0]                bank_eligible;
  logic        [ NUM_BANKS-1:0]                bank_winner;
  logic                                        bank_any;
  bank_t                                       winner_bank;
  index_t                                      winner_index;
  page_t                                       new_page;

  // Cell at the allocation stage
  logic                                        cell_valid;
  slot_t                                       slot;
  port_t                                       cell_port;
  logic                                        cell_first;
  logic                                        cell_last;
  logic                                        cell_bad;
  logic                                        cell_empty;
  logic                                        cell_place;
  logic                                        cell_chain;
  logic                                        cell_abort;
  logic                                        cell_cut_through;
  logic                                        cell_writer_wait;
  logic                                        cell_ct_end;
  logic                                        cell_sf_end;
  logic                                        cell_discard;
  logic                                        cell_enqueue;
  logic                                        cell_need_hold;
  logic                                        hold_room;
  logic                                        cell_room;
  logic                                        chain_ok;
  logic                                        cell_fire;

  // Per-port frame context
  page_t                                       head_r              [ NUM_PORTS];
  page_t                                       head_nxt            [ NUM_PORTS];
  page_t                                       prev_r              [ NUM_PORTS];
  page_t                                       prev_nxt            [ NUM_PORTS];
  cell_count_t                                 placed_r            [ NUM_PORTS];
  cell_count_t                                 placed_nxt          [ NUM_PORTS];
  port_map_t                                   copies_r            [ NUM_PORTS];
  port_map_t                                   copies_nxt          [ NUM_PORTS];
  logic        [ NUM_PORTS-1:0]                epoch_r;
  logic        [ NUM_PORTS-1:0]                epoch_nxt;
  logic        [ NUM_PORTS-1:0]                drop_r;
  logic        [ NUM_PORTS-1:0]                drop_nxt;
  logic        [ NUM_PORTS-1:0]                ct_r;
  logic        [ NUM_PORTS-1:0]                ct_nxt;
  pending_t                                    pending_r           [ NUM_PORTS];
  pending_t                                    pending_nxt         [ NUM_PORTS];
  logic        [ NUM_PORTS-1:0]                pending_zero;
  logic        [ NUM_PORTS-1:0]                chain_issue;
  logic        [ NUM_PORTS-1:0]                chain_retire;
  logic        [ NUM_PORTS-1:0]                chain_issue_r;

  // Per-port cut-through writer
  logic        [ NUM_PORTS-1:0]                ws_active_r;
  logic        [ NUM_PORTS-1:0]                ws_active_nxt;
  page_t                                       ws_head_r           [ NUM_PORTS];
  page_t                                       ws_head_nxt         [ NUM_PORTS];
  cell_count_t                                 ws_committed_r      [ NUM_PORTS];
  cell_count_t                                 ws_committed_nxt    [ NUM_PORTS];
  cell_count_t                                 ct_cells_r          [ NUM_PORTS];
  cell_count_t                                 ct_cells_nxt        [ NUM_PORTS];
  logic        [ NUM_PORTS-1:0]                end_armed_r;
  logic        [ NUM_PORTS-1:0]                end_armed_nxt;
  logic        [ NUM_PORTS-1:0]                ct_queued_r;
  logic        [ NUM_PORTS-1:0]                ct_queued_nxt;
  logic        [ NUM_PORTS-1:0]                end_aborted_r;
  logic        [ NUM_PORTS-1:0]                end_aborted_nxt;
  length_t                                     end_length_r        [ NUM_PORTS];
  length_t                                     end_length_nxt      [ NUM_PORTS];

  // Writer end output
  logic        [ NUM_PORTS-1:0]                end_request;
  logic        [ NUM_PORTS-1:0]                end_upper;
  logic        [ NUM_PORTS-1:0]                end_grant;
  logic        [ NUM_PORTS-1:0]                end_mask_r;
  logic        [ NUM_PORTS-1:0]                end_mask_nxt;
  port_t                                       end_port;
  logic                                        end_load;
  logic                                        end_valid_r;
  logic                                        end_valid_nxt;
  writer_end_t                                 end_out_r;
  writer_end_t                                 end_out_nxt;

  // Context update stage
  logic                                        update_valid_r;
  port_t                                       update_port_r;
  page_t                                       update_page_r;
  logic                                        update_place_r;
  logic                                        update_first_r;
  logic                                        update_last_r;
  logic                                        update_bad_r;
  logic                                        update_empty_r;
  logic                                        update_ct_start_r;
  logic                                        update_ct_end_r;
  length_t                                     update_length_r;
  port_map_t                                   update_copies_r;
  logic                                        update_epoch_r;

  // Frame end stage
  logic                                        end_stage_valid_r;
  frame_t                                      end_stage_frame_r;
  frame_t                                      end_stage_frame_nxt;

  // Holding queue, kept in age order
  logic        [HOLD_DEPTH-1:0]                hold_valid_r;
  logic        [HOLD_DEPTH-1:0]                hold_valid_nxt;
  logic        [HOLD_DEPTH-1:0]                hold_safe_r;
  logic        [HOLD_DEPTH-1:0]                hold_safe_nxt;
  frame_t                                      hold_frame_r        [HOLD_DEPTH];
  frame_t                                      hold_frame_nxt      [HOLD_DEPTH];
  hold_count_t                                 hold_count_r;
  hold_count_t                                 hold_count_nxt;
  logic        [HOLD_DEPTH-1:0]                hold_ready;
  hold_index_t                                 hold_select;
  logic                                        hold_load;
  logic                                        hold_insert_safe;

  // Enqueue and discard outputs
  logic                                        enqueue_valid_r;
  logic                                        enqueue_valid_nxt;
  frame_t                                      enqueue_frame_r;
  logic                                        discard_valid_r;
  logic                                        discard_valid_nxt;
  release_t                                    discard_r;

  // ---------------------------------------------------------------------------
  // Round-robin pick
  // ---------------------------------------------------------------------------

  // Hold back a port whose ended frame waits for its chain writes, so they drain,
  // and a cut-through request while the port's last writer has not ended
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_writer_busy[port] = ws_active_r[port] && i_cell_info[port].first
          && !i_cell_info[port].last && i_cell_info[port].user.cut_through;
    end
  end

  assign pick_request = i_cell_valid & ~port_wait_r & ~port_writer_busy;
  assign pick_upper   = pick_request & rr_mask_r;
  assign pick_any     = (pick_request != '0);

  always_comb begin
    if (pick_upper != '0) begin
      pick_grant = pick_upper & (~pick_upper + NUM_PORTS'(1));
    end else begin
      pick_grant = pick_request & (~pick_request + NUM_PORTS'(1));
    end
  end

  always_comb begin
    pick_port = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (pick_grant[port]) begin
        pick_port = pick_port | PORT_W'(port);
      end
    end
  end

  assign o_cell_ready = pick_grant & {NUM_PORTS{pick_enable}};

  always_comb begin
    rr_mask_nxt = rr_mask_r;
    if (pick_enable && pick_any) begin
      rr_mask_nxt = ~((pick_grant << 1) - NUM_PORTS'(1));
    end
  end

  // ---------------------------------------------------------------------------
  // Admission slot
  // ---------------------------------------------------------------------------

  assign admit_advance   = admit_valid_r && (slot_count_r != SLOT_COUNT_W'(SLOT_DEPTH));
  assign pick_enable     = !admit_valid_r || admit_advance;
  assign admit_valid_nxt = pick_enable ? pick_any : admit_valid_r;

  // Admit every copy until admission control supplies the surviving map
  assign admit_copies    = admit_info_r.user.port_map;

  // Check cut-through speeds against every destination
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        speed_ok_nxt[source][dest] = i_settings.port_speed[source] >= i_settings.port_speed[dest];
      end
    end
  end

  assign admit_speed_ok = (admit_copies & ~speed_ok_r[admit_port_r]) == '0;

  always_ff @(posedge i_clk) begin
    if (pick_enable && pick_any) begin
      admit_port_r <= pick_port;
      admit_data_r <= i_cell_data[pick_port];
      admit_info_r <= i_cell_info[pick_port];
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation slots
  // ---------------------------------------------------------------------------

  // Two slots let the upstream stages move on registered state alone
  assign cell_valid = (slot_count_r != '0);
  assign slot       = slot_r[slot_read_r];
  assign cell_port  = slot.port;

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

  always_ff @(posedge i_clk) begin
    if (admit_advance) begin
      slot_r[slot_write_r].port     <= admit_port_r;
      slot_r[slot_write_r].info     <= admit_info_r;
      slot_r[slot_write_r].copies   <= admit_copies;
      slot_r[slot_write_r].speed_ok <= admit_speed_ok;
      slot_data_r[slot_write_r]     <= admit_data_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank choice
  // ---------------------------------------------------------------------------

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

  assign bank_eligible = i_alloc_available & i_bank_write_ready;
  assign bank_any      = (bank_eligible != '0);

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

  // ---------------------------------------------------------------------------
  // Allocation stage
  // ---------------------------------------------------------------------------

  // Classify the cell
  assign cell_first = slot.info.first;
  assign cell_last = slot.info.last;
  assign cell_bad = slot.info.bad;
  assign cell_empty = cell_first && (slot.copies == '0);
  assign cell_place = !cell_bad && !cell_empty && (cell_first || !drop_nxt[cell_port]);
  assign cell_chain = cell_place && !cell_first;
  assign cell_abort = cell_bad && !cell_first && !drop_nxt[cell_port];
  assign cell_cut_through = cell_place && cell_first && !cell_last && slot.info.user.cut_through
      && slot.speed_ok;

  // A cut-through frame waits for the port's previous writer end, which the pick
  // mask misses when the previous frame's head was still in flight
  assign cell_writer_wait = cell_cut_through && ws_active_nxt[cell_port];
  assign cell_ct_end = !cell_first && ct_nxt[cell_port] && cell_last;
  assign cell_sf_end = cell_place && cell_last && (cell_first || !ct_nxt[cell_port]);
  assign cell_discard = cell_abort && !ct_nxt[cell_port];
  assign cell_enqueue = cell_cut_through || cell_sf_end;

  // Reserve downstream room from registered state only
  assign cell_need_hold = cell_place && (cell_last || (cell_first && slot.info.user.cut_through));
  assign hold_room = (hold_count_r + HOLD_COUNT_W'(end_stage_valid_r)) < HOLD_COUNT_W'(HOLD_DEPTH);
  assign cell_room = (!cell_need_hold || hold_room) && (!cell_bad || !discard_valid_r);

  // Check the link bank of the previous page with the data bank
  assign chain_ok = cell_first || i_chain_ready[page_bank(prev_nxt[cell_port])];
  assign cell_fire = cell_valid && cell_room && !cell_writer_wait
      && (!cell_place || (bank_any && chain_ok));

  assign o_alloc_valid = cell_fire && cell_place;
  assign o_alloc_bank = winner_bank;
  assign o_alloc_stall = cell_valid && cell_place && !bank_any;

  assign o_bank_write_valid = cell_fire && cell_place;
  assign o_bank_write_page = new_page;
  assign o_bank_write_data = slot_data_r[slot_read_r];

  assign o_chain_valid = cell_fire && cell_chain;
  assign o_chain_page = prev_nxt[cell_port];
  assign o_chain_next = new_page;
  assign o_chain_tag = cell_port;

  // ---------------------------------------------------------------------------
  // Frame context
  // ---------------------------------------------------------------------------

  // Apply a placed cell to its port's context one cycle later, so the late fire
  // signal drives only the outputs and this stage. Reads at the allocation stage
  // take the next-state values, which already hold that update.
  always_ff @(posedge i_clk) begin
    update_port_r     <= cell_port;
    update_page_r     <= new_page;
    update_place_r    <= cell_place;
    update_first_r    <= cell_first;
    update_last_r     <= cell_last;
    update_bad_r      <= cell_bad;
    update_empty_r    <= cell_empty;
    update_ct_start_r <= cell_cut_through;
    update_ct_end_r   <= cell_ct_end;
    update_length_r   <= slot.info.length;
    update_copies_r   <= slot.copies;
    update_epoch_r    <= i_epoch;
  end

  always_comb begin
    head_nxt   = head_r;
    prev_nxt   = prev_r;
    placed_nxt = placed_r;
    copies_nxt = copies_r;
    epoch_nxt  = epoch_r;
    drop_nxt   = drop_r;
    ct_nxt     = ct_r;

    if (update_valid_r) begin
      // Place the cell
      if (update_place_r) begin
        prev_nxt[update_port_r] = update_page_r;
        if (update_first_r) begin
          head_nxt[update_port_r]   = update_page_r;
          placed_nxt[update_port_r] = CELL_COUNT_W'(1);
          copies_nxt[update_port_r] = update_copies_r;
          epoch_nxt[update_port_r]  = update_epoch_r;
          ct_nxt[update_port_r]     = update_ct_start_r;
        end else begin
          placed_nxt[update_port_r] = placed_r[update_port_r] + CELL_COUNT_W'(1);
        end
      end

      // Drop a frame with no copy left
      if (update_empty_r && !update_last_r) begin
        drop_nxt[update_port_r] = 1'b1;
      end

      // Close the frame
      if (update_last_r) begin
        drop_nxt[update_port_r] = 1'b0;
        ct_nxt[update_port_r]   = 1'b0;
      end
    end
  end

  // Count outstanding chain writes. The late issue bit is registered before it is
  // added, and counts as outstanding while it waits there.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      chain_issue[port] = o_chain_valid && (cell_port == PORT_W'(port));
      chain_retire[port] = i_chain_done && (i_chain_done_tag == PORT_W'(port));
      pending_nxt[port]  = pending_r[port] + PENDING_W'(chain_issue_r[port])
          - PENDING_W'(chain_retire[port]);
      pending_zero[port] = (pending_r[port] == '0) && !chain_issue_r[port];
    end
  end

  // ---------------------------------------------------------------------------
  // Cut-through writer
  // ---------------------------------------------------------------------------

  // Publish the placed count once every chain write issued before it is done
  always_comb begin
    ws_active_nxt    = ws_active_r;
    ws_head_nxt      = ws_head_r;
    ws_committed_nxt = ws_committed_r;
    ct_cells_nxt     = ct_cells_r;
    end_armed_nxt    = end_armed_r;
    ct_queued_nxt    = ct_queued_r;
    end_aborted_nxt  = end_aborted_r;
    end_length_nxt   = end_length_r;

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (ws_active_r[port] && pending_zero[port]) begin
        ws_committed_nxt[port] = ct_cells_r[port];
      end
    end

    // Release the writer once its end is taken
    if (end_valid_r && i_writer_end_ready) begin
      ws_active_nxt[end_out_r.src_port] = 1'b0;
    end

    if (end_load) begin
      end_armed_nxt[end_port] = 1'b0;
    end

    if (enqueue_valid_r && i_enqueue_ready && enqueue_frame_r.cut_through) begin
      ct_queued_nxt[enqueue_frame_r.src_port] = 1'b1;
    end

    if (update_valid_r) begin
      // Start a writer
      if (update_ct_start_r) begin
        ws_active_nxt[update_port_r]    = 1'b1;
        ws_head_nxt[update_port_r]      = update_page_r;
        ws_committed_nxt[update_port_r] = '0;
        ct_cells_nxt[update_port_r]     = CELL_COUNT_W'(1);
        ct_queued_nxt[update_port_r]    = 1'b0;
      end else if (update_place_r && ct_r[update_port_r]) begin
        ct_cells_nxt[update_port_r] = ct_cells_r[update_port_r] + CELL_COUNT_W'(1);
      end

      // End it on the last cell, good or bad. Every cell placed before a bad one is full.
      if (update_ct_end_r) begin
        end_armed_nxt[update_port_r]   = 1'b1;
        end_aborted_nxt[update_port_r] = update_bad_r;
        if (update_bad_r) begin
          end_length_nxt[update_port_r] = length_t'(ct_cells_r[update_port_r]) << CELL_SHIFT;
        end else begin
          end_length_nxt[update_port_r] = update_length_r;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_writer_state[port].active    = ws_active_r[port];
      o_writer_state[port].head      = ws_head_r[port];
      o_writer_state[port].committed = ws_committed_r[port];
    end
  end

  // Send a writer end once its cells are committed and its frame is in the queue unit
  assign end_request = end_armed_r & pending_zero & ct_queued_r;
  assign end_upper   = end_request & end_mask_r;
  assign end_load    = (end_request != '0) && (!end_valid_r || i_writer_end_ready);

  always_comb begin
    if (end_upper != '0) begin
      end_grant = end_upper & (~end_upper + NUM_PORTS'(1));
    end else begin
      end_grant = end_request & (~end_request + NUM_PORTS'(1));
    end
  end

  always_comb begin
    end_port = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (end_grant[port]) begin
        end_port = end_port | PORT_W'(port);
      end
    end
  end

  always_comb begin
    end_mask_nxt  = end_mask_r;
    end_valid_nxt = end_valid_r && !i_writer_end_ready;
    end_out_nxt   = end_out_r;
    if (end_load) begin
      end_mask_nxt         = ~((end_grant << 1) - NUM_PORTS'(1));
      end_valid_nxt        = 1'b1;
      end_out_nxt.head     = ws_head_r[end_port];
      end_out_nxt.src_port = end_port;
      end_out_nxt.length   = end_length_r[end_port];
      end_out_nxt.aborted  = end_aborted_r[end_port];
    end
  end

  assign o_writer_end_valid = end_valid_r;
  assign o_writer_end       = end_out_r;

  // ---------------------------------------------------------------------------
  // Frame end
  // ---------------------------------------------------------------------------

  always_comb begin
    end_stage_frame_nxt             = '0;
    end_stage_frame_nxt.head        = cell_first ? new_page : head_nxt[cell_port];
    end_stage_frame_nxt.length      = cell_cut_through ? '0 : slot.info.length;
    end_stage_frame_nxt.stream      = slot.info.user.stream;
    end_stage_frame_nxt.class_id    = slot.info.user.class_id;
    end_stage_frame_nxt.color       = slot.info.user.color;
    end_stage_frame_nxt.src_port    = cell_port;
    end_stage_frame_nxt.port_map    = cell_first ? slot.copies : copies_nxt[cell_port];
    end_stage_frame_nxt.cut_through = cell_cut_through;
    end_stage_frame_nxt.epoch       = cell_first ? i_epoch : epoch_nxt[cell_port];
  end

  // Load the frame end stage every cycle, as its valid bit alone says whether it holds a frame,
  // and keep the late fire signal off the data enables
  always_ff @(posedge i_clk) begin
    end_stage_frame_r <= end_stage_frame_nxt;
    if (!discard_valid_r) begin
      discard_r.head      <= head_nxt[cell_port];
      discard_r.cells     <= placed_nxt[cell_port];
      discard_r.head_only <= 1'b0;
    end
  end

  // A store-and-forward frame is safe once its port has no chain write outstanding
  assign hold_insert_safe = end_stage_frame_r.cut_through
      || pending_zero[end_stage_frame_r.src_port];

  // Pick the oldest safe frame with no older frame from its port
  always_comb begin
    for (int entry = 0; entry < HOLD_DEPTH; entry++) begin
      hold_ready[entry] = hold_valid_r[entry] && hold_safe_r[entry];
      for (int older = 0; older < entry; older++) begin
        if (hold_valid_r[older]
            && (hold_frame_r[older].src_port == hold_frame_r[entry].src_port)) begin
          hold_ready[entry] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    hold_select = '0;
    for (int entry = HOLD_DEPTH - 1; entry >= 0; entry--) begin
      if (hold_ready[entry]) begin
        hold_select = HOLD_INDEX_W'(entry);
      end
    end
  end

  assign hold_load = (hold_ready != '0) && (!enqueue_valid_r || i_enqueue_ready);

  always_comb begin
    hold_valid_nxt = hold_valid_r;
    hold_safe_nxt  = hold_safe_r;
    hold_frame_nxt = hold_frame_r;

    // Remove the loaded frame and close the gap
    if (hold_load) begin
      for (int entry = 0; entry < HOLD_DEPTH - 1; entry++) begin
        if (HOLD_INDEX_W'(entry) >= hold_select) begin
          hold_valid_nxt[entry] = hold_valid_r[entry+1];
          hold_safe_nxt[entry]  = hold_safe_r[entry+1];
          hold_frame_nxt[entry] = hold_frame_r[entry+1];
        end
      end
      hold_valid_nxt[HOLD_DEPTH-1] = 1'b0;
    end

    // Mark frames whose chain writes have drained
    for (int entry = 0; entry < HOLD_DEPTH; entry++) begin
      if (pending_zero[hold_frame_nxt[entry].src_port]) begin
        hold_safe_nxt[entry] = 1'b1;
      end
    end

    // Append the ended frame
    hold_count_nxt = hold_count_r - HOLD_COUNT_W'(hold_load);
    if (end_stage_valid_r) begin
      for (int entry = 0; entry < HOLD_DEPTH; entry++) begin
        if (hold_count_nxt == HOLD_COUNT_W'(entry)) begin
          hold_valid_nxt[entry] = 1'b1;
          hold_safe_nxt[entry]  = hold_insert_safe;
          hold_frame_nxt[entry] = end_stage_frame_r;
        end
      end
      hold_count_nxt = hold_count_nxt + HOLD_COUNT_W'(1);
    end
  end

  // Hold back ports with a frame still waiting for chain writes
  always_comb begin
    port_wait_nxt = end_armed_r;
    for (int entry = 0; entry < HOLD_DEPTH; entry++) begin
      if (hold_valid_r[entry] && !hold_safe_r[entry]) begin
        port_wait_nxt[hold_frame_r[entry].src_port] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Enqueue and discard outputs
  // ---------------------------------------------------------------------------

  assign enqueue_valid_nxt = hold_load || (enqueue_valid_r && !i_enqueue_ready);
  assign discard_valid_nxt = (cell_fire && cell_discard) || (discard_valid_r && !i_discard_ready);

  always_ff @(posedge i_clk) begin
    if (hold_load) begin
      enqueue_frame_r <= hold_frame_r[hold_select];
    end
  end

  assign o_enqueue_valid = enqueue_valid_r;
  assign o_enqueue_frame = enqueue_frame_r;
  assign o_discard_valid = discard_valid_r;
  assign o_discard       = discard_r;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r         <= '0;
      port_wait_r       <= '0;
      chain_issue_r     <= '0;
      admit_valid_r     <= 1'b0;
      speed_ok_r        <= '0;
      slot_write_r      <= '0;
      slot_read_r       <= '0;
      slot_count_r      <= '0;
      drop_r            <= '0;
      ct_r              <= '0;
      ws_active_r       <= '0;
      end_armed_r       <= '0;
      ct_queued_r       <= '0;
      end_mask_r        <= '0;
      end_valid_r       <= 1'b0;
      end_stage_valid_r <= 1'b0;
      update_valid_r    <= 1'b0;
      hold_valid_r      <= '0;
      hold_safe_r       <= '0;
      hold_count_r      <= '0;
      enqueue_valid_r   <= 1'b0;
      discard_valid_r   <= 1'b0;
      for (int first = 0; first < NUM_BANKS; first++) begin
        for (int second = 0; second < NUM_BANKS; second++) begin
          rank_r[first][second] <= (first <= second);
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        pending_r[port]      <= '0;
        ws_committed_r[port] <= '0;
        ws_head_r[port]      <= '0;
        ct_cells_r[port]     <= '0;
      end
    end else begin
      rr_mask_r         <= rr_mask_nxt;
      port_wait_r       <= port_wait_nxt;
      chain_issue_r     <= chain_issue;
      admit_valid_r     <= admit_valid_nxt;
      speed_ok_r        <= speed_ok_nxt;
      slot_write_r      <= slot_write_nxt;
      slot_read_r       <= slot_read_nxt;
      slot_count_r      <= slot_count_nxt;
      drop_r            <= drop_nxt;
      ct_r              <= ct_nxt;
      ws_active_r       <= ws_active_nxt;
      end_armed_r       <= end_armed_nxt;
      ct_queued_r       <= ct_queued_nxt;
      end_mask_r        <= end_mask_nxt;
      end_valid_r       <= end_valid_nxt;
      end_stage_valid_r <= cell_fire && cell_enqueue;
      update_valid_r    <= cell_fire;
      hold_valid_r      <= hold_valid_nxt;
      hold_safe_r       <= hold_safe_nxt;
      hold_count_r      <= hold_count_nxt;
      enqueue_valid_r   <= enqueue_valid_nxt;
      discard_valid_r   <= discard_valid_nxt;
      rank_r            <= rank_nxt;
      pending_r         <= pending_nxt;
      ws_committed_r    <= ws_committed_nxt;
      ws_head_r         <= ws_head_nxt;
      ct_cells_r        <= ct_cells_nxt;
    end
  end

  // Frame data fields carry no reset
  always_ff @(posedge i_clk) begin
    head_r        <= head_nxt;
    prev_r        <= prev_nxt;
    placed_r      <= placed_nxt;
    copies_r      <= copies_nxt;
    epoch_r       <= epoch_nxt;
    end_aborted_r <= end_aborted_nxt;
    end_length_r  <= end_length_nxt;
    end_out_r     <= end_out_nxt;
    hold_frame_r  <= hold_frame_nxt;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS

  // Hold the checks off until the first reset, as nothing is defined before it
  logic reset_seen;
  logic check_off;

  initial begin
    reset_seen = 1'b0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign check_off = !i_rst_n || !reset_seen;

  a_one_bank :
  assert property (@(posedge i_clk) disable iff (check_off) $onehot0(
      bank_winner
  ) && (bank_any == (bank_winner != '0)))
  else $error("%m: bank choice is not one-hot");

  a_alloc_is_write :
  assert property (@(posedge i_clk) disable iff (check_off)
    (o_alloc_valid == o_bank_write_valid) && (!o_alloc_valid || (page_bank(
      o_bank_write_page
  ) == o_alloc_bank)))
  else $error("%m: allocation and data write disagree");

  a_write_bank_ready :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_bank_write_valid |-> i_alloc_available[o_alloc_bank] && i_bank_write_ready[o_alloc_bank])
  else $error("%m: write to a bank that is not available and ready");

  a_write_page :
  assert property (@(posedge i_clk) disable iff (check_off) o_bank_write_valid |-> page_index(
      o_bank_write_page
  ) == i_alloc_index[o_alloc_bank])
  else $error("%m: written page is not the popped cache head");

  a_chain_ready :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_chain_valid |-> i_chain_ready[page_bank(
      o_chain_page
  )])
  else $error("%m: chain write without link room");

  a_chain_with_write :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_chain_valid |-> o_bank_write_valid && (o_chain_next == o_bank_write_page))
  else $error("%m: chain write without its data write");

  a_enqueue_stable :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_enqueue_valid && !i_enqueue_ready |=> o_enqueue_valid && $stable(
      o_enqueue_frame
  ))
  else $error("%m: enqueue changed before it was taken");

  a_writer_end_stable :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_writer_end_valid && !i_writer_end_ready |=> o_writer_end_valid && $stable(
      o_writer_end
  ))
  else $error("%m: writer end changed before it was taken");

  a_discard_stable :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_discard_valid && !i_discard_ready |=> o_discard_valid && $stable(
      o_discard
  ))
  else $error("%m: discard changed before it was taken");

  a_hold_count :
  assert property (@(posedge i_clk) disable iff (check_off)
    (hold_count_r <= HOLD_COUNT_W'(HOLD_DEPTH)) && (HOLD_COUNT_W'($countones(
      hold_valid_r
  )) == hold_count_r))
  else $error("%m: holding queue count is wrong");

  a_hold_no_overflow :
  assert property (@(posedge i_clk) disable iff (check_off)
    end_stage_valid_r |-> (hold_count_r - HOLD_COUNT_W'(hold_load)) < HOLD_COUNT_W'(HOLD_DEPTH))
  else $error("%m: holding queue overflow");

  a_slot_count :
  assert property (@(posedge i_clk) disable iff (check_off)
    slot_count_r <= SLOT_COUNT_W'(SLOT_DEPTH))
  else $error("%m: allocation slot count out of range");

  a_discard_room :
  assert property (@(posedge i_clk) disable iff (check_off)
    cell_fire && cell_discard |-> !discard_valid_r)
  else $error("%m: discard overwritten");

  a_writer_once :
  assert property (@(posedge i_clk) disable iff (check_off)
    cell_fire && cell_cut_through |-> !ws_active_nxt[cell_port] && !end_armed_nxt[cell_port])
  else $error("%m: cut-through frame started over an unfinished writer");

  a_cell_in_frame :
  assert property (@(posedge i_clk) disable iff (check_off)
    cell_valid && cell_first |-> !drop_nxt[cell_port] && !ct_nxt[cell_port])
  else $error("%m: first cell inside an open frame");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_checks
    a_cell_stable :
    assert property (@(posedge i_clk) disable iff (check_off)
      i_cell_valid[port] && !o_cell_ready[port] |=> i_cell_valid[port]
        && $stable(
        i_cell_data[port]
    ) && $stable(
        i_cell_info[port]
    ))
    else $error("%m: ingress cell changed before it was taken");

    a_pending_no_wrap :
    assert property (@(posedge i_clk) disable iff (check_off)
      !(pending_r[port] == '1 && chain_issue_r[port]))
    else $error("%m: chain write count overflow");

    a_done_expected :
    assert property (@(posedge i_clk) disable iff (check_off)
      i_chain_done && i_chain_done_tag == PORT_W'(port) |-> pending_r[port] != '0 || chain_issue_r[port])
    else $error("%m: chain done with no write outstanding");

    a_committed_bound :
    assert property (@(posedge i_clk) disable iff (check_off)
      ws_active_r[port] |-> ws_committed_r[port] <= ct_cells_r[port])
    else $error("%m: committed count ahead of placed cells");
  end

  // Corner cases reached
  c_writer_wait :
  cover property (@(posedge i_clk) disable iff (check_off) cell_valid && cell_writer_wait);

  c_hold_full :
  cover property (@(posedge i_clk) disable iff (check_off) cell_valid && cell_need_hold && !hold_room);

  c_port_held :
  cover property (@(posedge i_clk) disable iff (check_off) (i_cell_valid & port_wait_r) != '0);

  c_chain_stall :
  cover property (@(posedge i_clk) disable iff (check_off) cell_valid && cell_place && bank_any && !chain_ok);

  c_cut_through_abort :
  cover property (@(posedge i_clk) disable iff (check_off) cell_fire && cell_ct_end && cell_bad);

  c_discard :
  cover property (@(posedge i_clk) disable iff (check_off) cell_fire && cell_discard);

  c_empty_frame :
  cover property (@(posedge i_clk) disable iff (check_off) cell_fire && cell_empty && !cell_last);

  // Check that no store-and-forward frame goes out with a chain write still
  // outstanding: every write issued up to its last cell must be done by then
  int unsigned chain_issued_total[NUM_PORTS];
  int unsigned chain_done_total  [NUM_PORTS];
  int unsigned frame_mark        [NUM_PORTS] [$];

  always_ff @(posedge i_clk) begin
    if (check_off) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        chain_issued_total[port] <= 0;
        chain_done_total[port]   <= 0;
        frame_mark[port].delete();
      end
    end else begin
      if (o_chain_valid) begin
        chain_issued_total[cell_port] <= chain_issued_total[cell_port] + 1;
      end
      if (i_chain_done) begin
        chain_done_total[i_chain_done_tag] <= chain_done_total[i_chain_done_tag] + 1;
      end
      if (end_stage_valid_r && !end_stage_frame_r.cut_through) begin
        frame_mark[end_stage_frame_r.src_port].push_back(
            chain_issued_total[end_stage_frame_r.src_port]);
      end
      if (hold_load && !hold_frame_r[hold_select].cut_through) begin
        a_no_pending_enqueue :
        assert (frame_mark[hold_frame_r[hold_select].src_port].size() != 0 &&
                int'(chain_done_total[hold_frame_r[hold_select].src_port]
                     - frame_mark[hold_frame_r[hold_select].src_port][0]) >= 0)
        else $error("%m: frame enqueued with chain writes outstanding");
        if (frame_mark[hold_frame_r[hold_select].src_port].size() != 0) begin
          void'(frame_mark[hold_frame_r[hold_select].src_port].pop_front());
        end
      end
    end
  end

`endif

endmodule
