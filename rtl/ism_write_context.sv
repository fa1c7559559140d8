// Write pipeline frame context and cut-through writers

module ism_write_context
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lookup by the allocation stage, with this cycle's update applied
    input  port_t       i_lookup_port,
    output logic        o_lookup_drop,
    output logic        o_lookup_ct,
    output logic        o_lookup_writer_active,
    output page_t       o_lookup_head,
    output page_t       o_lookup_prev,
    output cell_count_t o_lookup_placed,
    output logic        o_lookup_epoch,

    // Context update of the last fired cell
    input logic                        i_update_valid,
    input port_t                       i_update_port,
    input page_t                       i_update_page,
    input logic                        i_update_place,
    input logic                        i_update_first,
    input logic                        i_update_last,
    input logic                        i_update_bad,
    input logic                        i_update_empty,
    input logic                        i_update_ct_start,
    input logic                        i_update_ct_end,
    input length_t                     i_update_length,
    input port_map_t                   i_update_copies,
    input port_map_t                   i_update_refused,
    input cell_count_t [NUM_PORTS-1:0] i_update_ingress_cells,
    input port_map_t                   i_update_held,
    input logic                        i_update_epoch,

    // Chain writes issued and done
    input logic  i_chain_valid,
    input port_t i_chain_tag,
    input logic  i_chain_done,
    input port_t i_chain_done_tag,

    // Frames taken by the queue unit
    input logic  i_enqueue_accept,
    input port_t i_enqueue_port,
    input logic  i_enqueue_cut_through,

    // Flush cut of a copy whose writer is active, sent on to admission with its frame tag
    input  logic       i_flush_cut_valid,
    input  port_t      i_flush_cut_src,
    input  port_t      i_flush_cut_dest,
    input  page_t      i_flush_cut_head,
    input  logic       i_flush_cut_lone,
    output logic       o_admit_cut_valid,
    output port_t      o_admit_cut_src,
    output port_t      o_admit_cut_dest,
    output frame_tag_t o_admit_cut_tag,
    output logic       o_admit_cut_lone,

    // Cut taken at admission, whose charges came back there
    input logic        i_cut_taken_valid,
    input port_t       i_cut_taken_src,
    input port_t       i_cut_taken_dest,
    input cell_count_t i_cut_taken_uncharged,

    // Port status
    output logic [NUM_PORTS-1:0] o_pending_zero,
    output logic [NUM_PORTS-1:0] o_writer_active,
    output logic [NUM_PORTS-1:0] o_end_armed,
    output logic [          1:0] o_epoch_writer,

    // Cut-through writers
    output writer_state_t [NUM_PORTS-1:0] o_writer_state,
    output logic                          o_writer_end_valid,
    output writer_end_t                   o_writer_end,
    input  logic                          i_writer_end_ready
);

  localparam int PENDING_W = 8;
  localparam int CELL_SHIFT = $clog2(CELL_BYTES);

  typedef logic [PENDING_W-1:0] pending_t;

  // Port selects
  logic        [NUM_PORTS-1:0] lookup_select;
  logic        [NUM_PORTS-1:0] update_select;
  logic        [NUM_PORTS-1:0] enqueue_select;
  logic        [NUM_PORTS-1:0] release_select;

  // Frame context
  page_t                       head_r          [NUM_PORTS];
  page_t                       head_nxt        [NUM_PORTS];
  page_t                       prev_r          [NUM_PORTS];
  page_t                       prev_nxt        [NUM_PORTS];
  cell_count_t                 placed_r        [NUM_PORTS];
  cell_count_t                 placed_nxt      [NUM_PORTS];
  logic        [NUM_PORTS-1:0] epoch_r;
  logic        [NUM_PORTS-1:0] epoch_nxt;
  logic        [NUM_PORTS-1:0] drop_r;
  logic        [NUM_PORTS-1:0] drop_nxt;
  logic        [NUM_PORTS-1:0] ct_r;
  logic        [NUM_PORTS-1:0] ct_nxt;

  // Chain write counts
  pending_t                    pending_r       [NUM_PORTS];
  pending_t                    pending_nxt     [NUM_PORTS];
  logic        [NUM_PORTS-1:0] pending_zero;
  logic        [NUM_PORTS-1:0] chain_issue;
  logic        [NUM_PORTS-1:0] chain_retire;
  logic        [NUM_PORTS-1:0] chain_issue_r;

  // Cut-through writer
  logic        [NUM_PORTS-1:0] ws_active_r;
  logic        [NUM_PORTS-1:0] ws_active_nxt;
  page_t                       ws_head_r       [NUM_PORTS];
  page_t                       ws_head_nxt     [NUM_PORTS];
  logic        [NUM_PORTS-1:0] ws_epoch_r;
  logic        [NUM_PORTS-1:0] ws_epoch_nxt;
  logic        [          1:0] ws_epochs_r;
  logic        [          1:0] ws_epochs_nxt;
  cell_count_t                 ws_committed_r  [NUM_PORTS];
  cell_count_t                 ws_committed_nxt[NUM_PORTS];
  logic        [NUM_PORTS-1:0] ws_last_r;
  logic        [NUM_PORTS-1:0] ws_last_nxt;
  cell_count_t                 ct_cells_r      [NUM_PORTS];
  cell_count_t                 ct_cells_nxt    [NUM_PORTS];
  logic        [NUM_PORTS-1:0] end_armed_r;
  logic        [NUM_PORTS-1:0] end_armed_nxt;
  logic        [NUM_PORTS-1:0] ct_queued_r;
  logic        [NUM_PORTS-1:0] ct_queued_nxt;
  logic        [NUM_PORTS-1:0] end_aborted_r;
  logic        [NUM_PORTS-1:0] end_aborted_nxt;
  length_t                     end_length_r    [NUM_PORTS];
  length_t                     end_length_nxt  [NUM_PORTS];

  // Per-destination charges and refusals of the cut-through frame
  typedef cell_count_t [NUM_PORTS-1:0] dest_cells_t;

  dest_cells_t                 ct_ingress_r       [NUM_PORTS];
  dest_cells_t                 ct_ingress_nxt     [NUM_PORTS];
  port_map_t                   cut_r              [NUM_PORTS];
  port_map_t                   cut_nxt            [NUM_PORTS];
  dest_cells_t                 cut_cells_r        [NUM_PORTS];
  dest_cells_t                 cut_cells_nxt      [NUM_PORTS];
  dest_cells_t                 cut_ingress_r      [NUM_PORTS];
  dest_cells_t                 cut_ingress_nxt    [NUM_PORTS];
  dest_cells_t                 charged_r          [NUM_PORTS];
  dest_cells_t                 charged_nxt        [NUM_PORTS];

  // Copies whose charges came back at a cut, and the pages then counted as uncharged
  port_map_t   [NUM_PORTS-1:0] returned_r;
  port_map_t   [NUM_PORTS-1:0] returned_nxt;
  port_map_t   [NUM_PORTS-1:0] returned_nxt_taken;
  cell_count_t                 uncharged_r        [NUM_PORTS];
  cell_count_t                 uncharged_nxt      [NUM_PORTS];
  cell_count_t                 uncharged_nxt_taken[NUM_PORTS];

  // Frame tags and flush cuts
  frame_tag_t  [NUM_PORTS-1:0] tag_r;
  logic                        cut_open;
  frame_tag_t                  cut_tag;
  logic                        admit_cut_valid_r;
  port_t                       admit_cut_src_r;
  port_t                       admit_cut_dest_r;
  frame_tag_t                  admit_cut_tag_r;
  logic                        admit_cut_lone_r;

  // Writer end output
  logic        [NUM_PORTS-1:0] end_request;
  logic        [NUM_PORTS-1:0] end_upper;
  logic        [NUM_PORTS-1:0] end_grant;
  logic        [NUM_PORTS-1:0] end_mask_r;
  logic        [NUM_PORTS-1:0] end_mask_nxt;
  logic                        end_load;
  logic                        end_valid_r;
  logic                        end_valid_nxt;
  writer_end_t                 end_out_r;
  writer_end_t                 end_out_nxt;

  // Decode port numbers, so that no port number reads or writes past the last port
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      lookup_select[port] = (i_lookup_port == PORT_W'(port));
      update_select[port] = i_update_valid && (i_update_port == PORT_W'(port));
      enqueue_select[port] = i_enqueue_accept && i_enqueue_cut_through
          && (i_enqueue_port == PORT_W'(port));
      release_select[port] = end_valid_r && i_writer_end_ready
          && (end_out_r.src_port == PORT_W'(port));
    end
  end

  // Apply the update to the frame context
  always_comb begin
    head_nxt   = head_r;
    prev_nxt   = prev_r;
    placed_nxt = placed_r;
    epoch_nxt  = epoch_r;
    drop_nxt   = drop_r;
    ct_nxt     = ct_r;

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (update_select[port]) begin
        // Place the cell
        if (i_update_place) begin
          prev_nxt[port] = i_update_page;
          if (i_update_first) begin
            head_nxt[port]   = i_update_page;
            placed_nxt[port] = CELL_COUNT_W'(1);
            epoch_nxt[port]  = i_update_epoch;
            ct_nxt[port]     = i_update_ct_start;
          end else begin
            placed_nxt[port] = placed_r[port] + CELL_COUNT_W'(1);
          end
        end

        // Drop a frame with no copy left
        if (i_update_empty && !i_update_last) begin
          drop_nxt[port] = 1'b1;
        end

        // Close the frame
        if (i_update_last) begin
          drop_nxt[port] = 1'b0;
          ct_nxt[port]   = 1'b0;
        end
      end
    end
  end

  // Read the context of the cell's port
  always_comb begin
    o_lookup_drop          = 1'b0;
    o_lookup_ct            = 1'b0;
    o_lookup_writer_active = 1'b0;
    o_lookup_head          = '0;
    o_lookup_prev          = '0;
    o_lookup_placed        = '0;
    o_lookup_epoch         = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (lookup_select[port]) begin
        o_lookup_drop          = drop_nxt[port];
        o_lookup_ct            = ct_nxt[port];
        o_lookup_writer_active = ws_active_nxt[port];
        o_lookup_head          = head_nxt[port];
        o_lookup_prev          = prev_nxt[port];
        o_lookup_placed        = placed_nxt[port];
        o_lookup_epoch         = epoch_nxt[port];
      end
    end
  end

  // Count outstanding chain writes. The late issue bit is registered before it is
  // added, and counts as outstanding while it waits there.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      chain_issue[port] = i_chain_valid && (i_chain_tag == PORT_W'(port));
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      chain_retire[port] = i_chain_done && (i_chain_done_tag == PORT_W'(port));
      pending_nxt[port]  = pending_r[port] + PENDING_W'(chain_issue_r[port])
          - PENDING_W'(chain_retire[port]);
      pending_zero[port] = (pending_r[port] == '0) && !chain_issue_r[port];
    end
  end

  assign o_pending_zero = pending_zero;

  // Publish the placed count once every chain write issued before it is done
  always_comb begin
    ws_active_nxt    = ws_active_r;
    ws_head_nxt      = ws_head_r;
    ws_epoch_nxt     = ws_epoch_r;
    ws_committed_nxt = ws_committed_r;
    ws_last_nxt      = ws_last_r;
    ct_cells_nxt     = ct_cells_r;
    end_armed_nxt    = end_armed_r;
    ct_queued_nxt    = ct_queued_r;
    end_aborted_nxt  = end_aborted_r;
    end_length_nxt   = end_length_r;
    ct_ingress_nxt   = ct_ingress_r;
    cut_nxt          = cut_r;
    cut_cells_nxt    = cut_cells_r;
    cut_ingress_nxt  = cut_ingress_r;
    charged_nxt      = charged_r;
    returned_nxt     = returned_r;
    uncharged_nxt    = uncharged_r;

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (ws_active_r[port] && pending_zero[port]) begin
        ws_committed_nxt[port] = ct_cells_r[port];
      end

      // Release the writer once its end is taken
      if (release_select[port]) begin
        ws_active_nxt[port] = 1'b0;
      end

      if (end_load && end_grant[port]) begin
        end_armed_nxt[port] = 1'b0;
      end

      if (enqueue_select[port]) begin
        ct_queued_nxt[port] = 1'b1;
      end

      if (update_select[port]) begin
        // Start a writer
        if (i_update_ct_start) begin
          ws_active_nxt[port]    = 1'b1;
          ws_head_nxt[port]      = i_update_page;
          ws_epoch_nxt[port]     = i_update_epoch;
          ws_committed_nxt[port] = '0;
          ws_last_nxt[port]      = 1'b0;
          ct_cells_nxt[port]     = CELL_COUNT_W'(1);
          ct_queued_nxt[port]    = 1'b0;
          cut_nxt[port]          = '0;
          returned_nxt[port]     = '0;
          uncharged_nxt[port]    = '0;
        end else if (i_update_place && ct_r[port]) begin
          ct_cells_nxt[port] = ct_cells_r[port] + CELL_COUNT_W'(1);
        end

        // Track the ingress cells of every copy still decided or held on charge
        if (i_update_ct_start || ct_r[port]) begin
          for (int dest = 0; dest < NUM_PORTS; dest++) begin
            if (i_update_copies[dest] || i_update_refused[dest] || i_update_held[dest]) begin
              ct_ingress_nxt[port][dest] = i_update_ingress_cells[dest];
            end
          end
        end

        // Count the cells charged to each copy, which a refused copy keeps paying for
        if (i_update_ct_start) begin
          for (int dest = 0; dest < NUM_PORTS; dest++) begin
            charged_nxt[port][dest] = CELL_COUNT_W'(i_update_copies[dest]);
          end
        end else if (ct_r[port]) begin
          for (int dest = 0; dest < NUM_PORTS; dest++) begin
            charged_nxt[port][dest] = charged_r[port][dest]
                + CELL_COUNT_W'(i_update_copies[dest] || i_update_held[dest]);
          end
        end

        // Cut a queued copy at the cells admitted before its refusal. A later flush
        // cut of a refused copy stops its charges and keeps its sent length.
        if (ct_r[port] && !i_update_first) begin
          for (int dest = 0; dest < NUM_PORTS; dest++) begin
            if (i_update_refused[dest] && !cut_r[port][dest]) begin
              cut_nxt[port][dest]         = 1'b1;
              cut_cells_nxt[port][dest]   = ct_cells_r[port];
              cut_ingress_nxt[port][dest] = i_update_ingress_cells[dest];
            end
          end
        end

        // End it on the last cell, good or bad. Every cell placed before a bad or
        // refused one is full, and a frame with no copy left stored nothing after it.
        if (i_update_ct_end) begin
          end_armed_nxt[port]   = 1'b1;
          ws_last_nxt[port]     = 1'b1;
          end_aborted_nxt[port] = i_update_bad || i_update_empty || drop_r[port];
          if (i_update_bad || i_update_empty || drop_r[port]) begin
            end_length_nxt[port] = length_t'(ct_cells_r[port]) << CELL_SHIFT;
          end else begin
            end_length_nxt[port] = i_update_length;
          end
        end
      end
    end
  end

  // Mark a copy cut at admission, which took back every charge of it, so that its writer end
  // returns none. The cut reaches here before the frame's last cell, so no writer start meets it.
  always_comb begin
    returned_nxt_taken  = returned_nxt;
    uncharged_nxt_taken = uncharged_nxt;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        if (i_cut_taken_valid && (i_cut_taken_src == PORT_W'(port)) && (i_cut_taken_dest == PORT_W'(dest))) begin
          returned_nxt_taken[port][dest] = 1'b1;
          uncharged_nxt_taken[port] = uncharged_nxt[port] + i_cut_taken_uncharged;
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_writer_state[port].active            = ws_active_r[port];
      o_writer_state[port].head              = ws_head_r[port];
      o_writer_state[port].committed         = ws_committed_r[port];
      o_writer_state[port].last_placed       = ws_last_r[port];
      o_writer_state[port].cut               = cut_r[port];
      o_writer_state[port].cut_cells         = cut_cells_r[port];
      o_writer_state[port].cut_ingress_cells = cut_ingress_r[port];
    end
  end

  // Flag the epochs that still have an active writer, for the leak sweep
  always_comb begin
    ws_epochs_nxt = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (ws_active_r[port]) begin
        ws_epochs_nxt[ws_epoch_r[port]] = 1'b1;
      end
    end
  end

  assign o_epoch_writer = ws_epochs_r;

  // Pass on a cut only while its frame is still open here, so that admission
  // is at most a few frames ahead and the tag names one frame
  always_comb begin
    cut_open = 1'b0;
    cut_tag  = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_flush_cut_src == PORT_W'(port)) begin
        cut_open = ct_r[port] && (head_r[port] == i_flush_cut_head);
        cut_tag  = tag_r[port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r             <= '0;
      admit_cut_valid_r <= 1'b0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (update_select[port] && i_update_first) begin
          tag_r[port] <= tag_r[port] + FRAME_TAG_W'(1);
        end
      end
      admit_cut_valid_r <= i_flush_cut_valid && cut_open;
    end
  end

  always_ff @(posedge i_clk) begin
    admit_cut_src_r  <= i_flush_cut_src;
    admit_cut_dest_r <= i_flush_cut_dest;
    admit_cut_tag_r  <= cut_tag;
    admit_cut_lone_r <= i_flush_cut_lone;
  end

  assign o_admit_cut_valid = admit_cut_valid_r;
  assign o_admit_cut_src   = admit_cut_src_r;
  assign o_admit_cut_dest  = admit_cut_dest_r;
  assign o_admit_cut_tag   = admit_cut_tag_r;
  assign o_admit_cut_lone  = admit_cut_lone_r;

  assign o_writer_active   = ws_active_r;
  assign o_end_armed       = end_armed_r;

  // Send a writer end once its cells are committed and its frame is in the queue unit
  assign end_request       = end_armed_r & pending_zero & ct_queued_r;
  assign end_upper         = end_request & end_mask_r;
  assign end_load          = (end_request != '0) && (!end_valid_r || i_writer_end_ready);

  always_comb begin
    if (end_upper != '0) begin
      end_grant = end_upper & (~end_upper + NUM_PORTS'(1));
    end else begin
      end_grant = end_request & (~end_request + NUM_PORTS'(1));
    end
  end

  always_comb begin
    end_mask_nxt  = end_mask_r;
    end_valid_nxt = end_valid_r && !i_writer_end_ready;
    end_out_nxt   = end_out_r;
    if (end_load) begin
      end_mask_nxt         = ~((end_grant << 1) - NUM_PORTS'(1));
      end_valid_nxt        = 1'b1;
      end_out_nxt.src_port = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (end_grant[port]) begin
          end_out_nxt.head            = ws_head_r[port];
          end_out_nxt.src_port        = PORT_W'(port);
          end_out_nxt.length          = end_length_r[port];
          end_out_nxt.aborted         = end_aborted_r[port];
          end_out_nxt.cut             = cut_r[port] | returned_r[port];
          end_out_nxt.cut_cells       = cut_cells_r[port];
          end_out_nxt.uncharged_pages = uncharged_r[port];
          for (int dest = 0; dest < NUM_PORTS; dest++) begin
            end_out_nxt.charged_cells[dest] = returned_r[port][dest] ? '0 : charged_r[port][dest];
            end_out_nxt.ingress_cells[dest] = returned_r[port][dest] ? '0 : ct_ingress_r[port][dest];
          end
        end
      end
    end
  end

  assign o_writer_end_valid = end_valid_r;
  assign o_writer_end       = end_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_issue_r <= '0;
      drop_r        <= '0;
      ct_r          <= '0;
      ws_active_r   <= '0;
      ws_last_r     <= '0;
      end_armed_r   <= '0;
      ct_queued_r   <= '0;
      end_mask_r    <= '0;
      end_valid_r   <= 1'b0;
      returned_r    <= '0;
      ws_epoch_r    <= '0;
      ws_epochs_r   <= '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        uncharged_r[port]    <= '0;
        cut_r[port]          <= '0;
        pending_r[port]      <= '0;
        ws_committed_r[port] <= '0;
        ws_head_r[port]      <= '0;
        ct_cells_r[port]     <= '0;
      end
    end else begin
      chain_issue_r  <= chain_issue;
      drop_r         <= drop_nxt;
      ct_r           <= ct_nxt;
      ws_active_r    <= ws_active_nxt;
      end_armed_r    <= end_armed_nxt;
      ct_queued_r    <= ct_queued_nxt;
      end_mask_r     <= end_mask_nxt;
      end_valid_r    <= end_valid_nxt;
      pending_r      <= pending_nxt;
      ws_committed_r <= ws_committed_nxt;
      ws_last_r      <= ws_last_nxt;
      ws_head_r      <= ws_head_nxt;
      ws_epoch_r     <= ws_epoch_nxt;
      ws_epochs_r    <= ws_epochs_nxt;
      ct_cells_r     <= ct_cells_nxt;
      cut_r          <= cut_nxt;
      returned_r     <= returned_nxt_taken;
      uncharged_r    <= uncharged_nxt_taken;
    end
  end

  // Frame data fields carry no reset
  always_ff @(posedge i_clk) begin
    head_r        <= head_nxt;
    prev_r        <= prev_nxt;
    placed_r      <= placed_nxt;
    ct_ingress_r  <= ct_ingress_nxt;
    cut_cells_r   <= cut_cells_nxt;
    cut_ingress_r <= cut_ingress_nxt;
    charged_r     <= charged_nxt;
    epoch_r       <= epoch_nxt;
    end_aborted_r <= end_aborted_nxt;
    end_length_r  <= end_length_nxt;
    end_out_r     <= end_out_nxt;
  end

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  // Keep the copies each writer still has, those taken at its first cell less the cuts sent
  // on. Once none is left, admission cuts the rest of the frame, so that only cells decided
  // before the last cut are still placed.
  localparam int LATE_CELLS = 6;

  port_map_t   [NUM_PORTS-1:0]      live_r;
  logic        [NUM_PORTS-1:0][3:0] late_r;

  // Count the stored cells of each writer's frame, and how each copy was cut. A copy
  // refused and never cut afterwards is charged for every one of them.
  cell_count_t                      frame_cells_r    [NUM_PORTS];
  port_map_t   [NUM_PORTS-1:0]      refused_held_r;
  port_map_t   [NUM_PORTS-1:0]      recut_r;
  cell_count_t                      end_frame_cells;
  port_map_t                        end_refused_held;
  port_map_t                        end_recut;
  port_map_t                        end_cut;
  dest_cells_t                      end_charged;
  dest_cells_t                      end_cut_cells;

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (update_select[port] && i_update_ct_start) begin
        frame_cells_r[port]  <= CELL_COUNT_W'(1);
        refused_held_r[port] <= '0;
        recut_r[port]        <= '0;
      end else if (update_select[port] && ct_r[port]) begin
        frame_cells_r[port] <= frame_cells_r[port] + CELL_COUNT_W'(i_update_place);
        for (int dest = 0; dest < NUM_PORTS; dest++) begin
          if (!i_update_first && i_update_refused[dest]) begin
            if (cut_r[port][dest]) begin
              recut_r[port][dest] <= 1'b1;
            end else begin
              refused_held_r[port][dest] <= i_update_held[dest];
            end
          end
        end
      end
    end
  end

  always_comb begin
    end_frame_cells  = '0;
    end_refused_held = '0;
    end_recut        = '0;
    end_cut          = '0;
    end_charged      = '0;
    end_cut_cells    = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (end_grant[port]) begin
        end_frame_cells  = frame_cells_r[port];
        end_refused_held = refused_held_r[port];
        end_recut        = recut_r[port];
        end_cut          = cut_r[port];
        end_charged      = charged_r[port];
        end_cut_cells    = cut_cells_r[port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      late_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (update_select[port] && i_update_ct_start) begin
          live_r[port] <= i_update_copies;
          late_r[port] <= '0;
        end else begin
          if (i_flush_cut_valid && cut_open && (i_flush_cut_src == PORT_W'(port))) begin
            for (int dest = 0; dest < NUM_PORTS; dest++) begin
              if (i_flush_cut_dest == PORT_W'(dest)) begin
                live_r[port][dest] <= 1'b0;
              end
            end
          end
          if (update_select[port] && i_update_place && ct_r[port] && (live_r[port] == '0) && (late_r[port] != '1)) begin
            late_r[port] <= late_r[port] + 4'd1;
          end
        end
      end
    end
  end

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_writer_end_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_writer_end_valid && !i_writer_end_ready |=> o_writer_end_valid && $stable(
      o_writer_end
  ))
  else $error("%m: writer end changed before it was taken");

  // A writer starts, a cycle after its first cell fired, on a port whose last writer has ended
  a_writer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_update_ct_start |-> (update_select & (ws_active_r | end_armed_r)) == '0)
  else $error("%m: cut-through frame started over an unfinished writer");

  // A refused copy is charged for every stored cell of its frame, and a copy cut while live
  // for the cells it took, which are the cells it sends. A copy refused at a cell that no copy
  // took is charged for no cell after it, so it is checked as a copy cut while live.
  for (genvar dest = 0; dest < NUM_PORTS; dest++) begin : g_dest_checks
    a_refused_charge :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      end_load && end_cut[dest] && end_refused_held[dest] && !end_recut[dest]
          |-> end_charged[dest] == end_frame_cells)
    else
      $error(
          "%m: refused copy to port %0d charged %0d cells of %0d",
          dest,
          end_charged[dest],
          end_frame_cells
      );

    a_cut_charge :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      end_load && end_cut[dest] && !end_refused_held[dest] |-> end_charged[dest] == end_cut_cells[dest])
    else
      $error(
          "%m: copy to port %0d cut while live charged %0d cells, sends %0d",
          dest,
          end_charged[dest],
          end_cut_cells[dest]
      );

    a_recut_charge :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      end_load && end_cut[dest] && end_refused_held[dest] && end_recut[dest] |->
          (end_charged[dest] > end_cut_cells[dest]) && (end_charged[dest] <= end_frame_cells))
    else
      $error("%m: refused copy to port %0d cut again charged %0d cells", dest, end_charged[dest]);
  end

  // Track the writer ends sent, so that a cut taken at admission is seen before its writer end
  logic [NUM_PORTS-1:0] end_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_sent_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (update_select[port] && i_update_ct_start) begin
          end_sent_r[port] <= 1'b0;
        end else if (end_load && end_grant[port]) begin
          end_sent_r[port] <= 1'b1;
        end
      end
    end
  end

  a_cut_taken_before_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_cut_taken_valid |-> ws_active_r[i_cut_taken_src] && !end_sent_r[i_cut_taken_src] &&
        !(end_load && end_grant[i_cut_taken_src]) && !returned_r[i_cut_taken_src][i_cut_taken_dest])
  else
    $error(
        "%m: cut of the copy to port %0d taken at admission after its writer end was sent",
        i_cut_taken_dest
    );

  a_returned_end_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    end_load |-> ((end_out_nxt.cut & returned_r[end_out_nxt.src_port]) == returned_r[end_out_nxt.src_port]))
  else $error("%m: a copy cut at admission is not marked cut in its writer end");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_checks
    a_pending_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !(pending_r[port] == '1 && chain_issue_r[port]))
    else $error("%m: chain write count overflow");

    a_done_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      chain_retire[port] |-> pending_r[port] != '0 || chain_issue_r[port])
    else $error("%m: chain done with no write outstanding");

    a_writer_stops :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      ws_active_r[port] && ct_r[port] |-> late_r[port] <= 4'(LATE_CELLS))
    else $error("%m: writer placed %0d cells after its last copy was cut", late_r[port]);

    a_committed_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      ws_active_r[port] |-> ws_committed_r[port] <= ct_cells_r[port])
    else $error("%m: committed count ahead of placed cells");
  end
`endif

endmodule
