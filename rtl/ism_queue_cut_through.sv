// Cut-through frame records and writer-end handling

module ism_queue_cut_through
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Copies of cut-through frames as they are enqueued
    input  logic                   i_copy_valid,
    input  logic                   i_copy_first,
    input  logic                   i_copy_last,
    input  logic                   i_copy_tracked,
    input  logic                   i_copy_owed,
    input  port_t                  i_copy_port,
    input  page_t                  i_copy_entry,
    // The destination map is expanded before it gets here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_t                 i_copy_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   [NUM_PORTS-1:0] o_port_busy_next,

    // Writer end
    input  logic        i_writer_end_valid,
    input  writer_end_t i_writer_end,
    output logic        o_writer_end_ready,
    output logic        o_notify,
    output writer_end_t o_notice,

    // Frame-state and descriptor updates of the writer end
    output logic        o_state_valid,
    output page_t       o_state_head,
    input  logic        i_state_ready,
    output logic        o_desc_valid,
    output page_t       o_desc_page,
    output descriptor_t o_desc,

    // Head install lookup
    input  logic        i_install_valid,
    // Only the frame identity and length of an installed head matter
    /* verilator lint_off UNUSEDSIGNAL */
    input  copy_t       i_install_copy,
    /* verilator lint_on UNUSEDSIGNAL */
    input  port_t       i_install_port,
    output length_t     o_install_length,
    output logic        o_install_aborted,
    output logic        o_install_bound,
    output cell_count_t o_install_ingress_cells,
    output cell_count_t o_install_charged_cells,
    output logic        o_install_cut,

    // Length fixes of queued copies
    output logic  o_fix_valid,
    output page_t o_fix_entry,
    output copy_t o_fix_copy,
    input  logic  i_fix_grant,

    // Record of the detached head kept until the flush removes it
    input logic  i_pin_valid,
    // Only the frame identity of the detached head matters
    /* verilator lint_off UNUSEDSIGNAL */
    input copy_t i_pin_copy,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lookup of a copy that the flush removes
    input  logic        i_flush_valid,
    // Only the frame identity and length of a removed copy matter
    /* verilator lint_off UNUSEDSIGNAL */
    input  copy_t       i_flush_copy,
    /* verilator lint_on UNUSEDSIGNAL */
    input  port_t       i_flush_port,
    output logic        o_flush_bound,
    output cell_count_t o_flush_cells,
    output cell_count_t o_flush_ingress_cells,

    // Copy that its walker ended while the writer is still active
    input logic  i_walker_cut_valid,
    input port_t i_walker_cut_src,
    input port_t i_walker_cut_dest,
    input page_t i_walker_cut_head,

    // Charges of removed or dropped copies, owed once their writer has ended
    output logic    o_owed_valid,
    output charge_t o_owed,
    input  logic    i_owed_ready,
    input  logic    i_owed_hold
);

  localparam int CELL_SHIFT = $clog2(CELL_BYTES);

  // Records, one per ingress port
  logic        [NUM_PORTS-1:0]                record_valid_r;
  logic        [NUM_PORTS-1:0]                record_valid_nxt;
  logic        [NUM_PORTS-1:0]                record_free;
  logic        [NUM_PORTS-1:0]                free_plain;
  logic        [NUM_PORTS-1:0]                free_removed;
  logic        [NUM_PORTS-1:0]                copy_block;
  logic        [NUM_PORTS-1:0]                record_complete_r;
  logic        [NUM_PORTS-1:0]                record_complete_nxt;
  logic        [NUM_PORTS-1:0]                record_ended_r;
  logic        [NUM_PORTS-1:0]                record_ended_nxt;
  logic        [NUM_PORTS-1:0]                record_aborted_r;
  port_map_t   [NUM_PORTS-1:0]                record_mask_r;
  port_map_t   [NUM_PORTS-1:0]                record_mask_nxt;
  page_t       [NUM_PORTS-1:0]                record_head_r;
  descriptor_t [NUM_PORTS-1:0]                record_desc_r;
  page_t       [NUM_PORTS-1:0][NUM_PORTS-1:0] record_entry_r;
  cell_count_t [NUM_PORTS-1:0][NUM_PORTS-1:0] record_ingress_r;
  port_map_t   [NUM_PORTS-1:0]                record_cut_r;
  cell_count_t [NUM_PORTS-1:0][NUM_PORTS-1:0] record_cut_cells_r;
  cell_count_t [NUM_PORTS-1:0][NUM_PORTS-1:0] record_charged_r;
  port_map_t   [NUM_PORTS-1:0]                record_owed_r;
  port_map_t   [NUM_PORTS-1:0]                record_owed_nxt;
  port_map_t   [NUM_PORTS-1:0]                owed_set_r;
  port_map_t   [NUM_PORTS-1:0]                owed_set_nxt;
  logic        [NUM_PORTS-1:0]                record_pin_r;
  logic        [NUM_PORTS-1:0]                record_pin_nxt;
  logic        [NUM_PORTS-1:0]                pin_match;
  logic                                       install_cut;

  // Record fields selected by port
  logic                                       end_valid;
  logic                                       end_complete;
  logic                                       end_ended;
  page_t                                      end_head;
  descriptor_t                                notice_desc;
  logic                                       install_hit;
  logic        [NUM_PORTS-1:0]                install_hits;
  logic                                       install_ended;
  length_t                                    install_length;
  logic                                       install_aborted;
  cell_count_t                                install_ingress;
  logic                                       install_dest_cut;
  cell_count_t                                install_cut_cells;
  cell_count_t                                install_charged;

  // Flush lookup
  port_t                                      flush_src;
  logic                                       flush_match;
  logic                                       flush_ended;
  page_t                                      flush_head;
  logic                                       flush_record;
  length_t                                    flush_length;
  cell_count_t                                flush_ingress;
  logic                                       flush_dest_cut;
  cell_count_t                                flush_charged;
  cell_count_t                                flush_copy_cells;
  cell_count_t                                flush_record_cells;

  // Owed charges
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] owed_candidate;
  logic                                       owed_keep;
  logic                                       owed_taken;
  logic                                       owed_found;
  logic        [NUM_PORTS-1:0]                owed_source_any;
  port_map_t                                  owed_source_pick;
  port_map_t   [NUM_PORTS-1:0]                owed_dest_pick;
  port_t       [NUM_PORTS-1:0]                owed_source_dest;
  charge_t     [NUM_PORTS-1:0]                owed_source_charge;
  port_t                                      owed_src;
  port_t                                      owed_dest;
  charge_t                                    owed_charge;
  logic                                       owed_valid_r;
  port_t                                      owed_src_r;
  port_t                                      owed_dest_r;
  charge_t                                    owed_r;

  // Writer end in progress
  logic                                       notify_r;
  writer_end_t                                notice_r;
  logic                                       state_pending_r;
  logic                                       accept;
  port_t                                      end_port;

  // Lookup and fixes
  port_t                                      install_src;
  logic                                       install_match;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] fix_candidate;
  logic                                       fix_keep;
  port_t                                      fix_next_src;
  port_t                                      fix_next_dest;
  logic                                       fix_installed;
  logic                                       fix_found;
  logic        [NUM_PORTS-1:0]                fix_source_any;
  port_map_t                                  fix_source_pick;
  port_map_t   [NUM_PORTS-1:0]                fix_dest_pick;
  port_t       [NUM_PORTS-1:0]                fix_source_dest;
  page_t       [NUM_PORTS-1:0]                fix_source_entry;
  cell_count_t [NUM_PORTS-1:0]                fix_source_ingress;
  logic        [NUM_PORTS-1:0]                fix_source_cut;
  copy_t       [NUM_PORTS-1:0]                fix_source_copy;
  cell_count_t [NUM_PORTS-1:0]                fix_source_cut_cells;
  cell_count_t [NUM_PORTS-1:0]                fix_source_charged;
  port_t                                      fix_src;
  port_t                                      fix_dest;
  page_t                                      fix_entry;
  copy_t                                      fix_copy;
  logic                                       fix_removed;
  logic                                       fix_valid_r;
  port_t                                      fix_src_r;
  port_t                                      fix_dest_r;
  page_t                                      fix_entry_r;
  copy_t                                      fix_copy_r;

  assign end_port    = i_writer_end.src_port;
  assign install_src = i_install_copy.src_port;
  assign flush_src   = i_flush_copy.src_port;

  // Select record fields by comparing every port, so that no port number reads past the last port
  always_comb begin
    end_valid         = 1'b0;
    end_complete      = 1'b0;
    end_ended         = 1'b0;
    end_head          = '0;
    notice_desc       = '0;
    install_hit       = 1'b0;
    install_ended     = 1'b0;
    install_length    = '0;
    install_aborted   = 1'b0;
    install_ingress   = '0;
    install_dest_cut  = 1'b0;
    install_cut_cells = '0;
    install_charged   = '0;
    flush_record      = 1'b0;
    flush_ended       = 1'b0;
    flush_head        = '0;
    flush_length      = '0;
    flush_ingress     = '0;
    flush_dest_cut    = 1'b0;
    flush_charged     = '0;
    for (int src = 0; src < NUM_PORTS; src++) begin
      if (end_port == PORT_W'(src)) begin
        end_valid    = record_valid_r[src];
        end_complete = record_complete_r[src];
        end_ended    = record_ended_r[src];
        end_head     = record_head_r[src];
      end
      if (notice_r.src_port == PORT_W'(src)) begin
        notice_desc = record_desc_r[src];
      end
      if (install_src == PORT_W'(src)) begin
        install_hit     = install_hits[src];
        install_ended   = record_ended_r[src];
        install_length  = record_desc_r[src].length;
        install_aborted = record_aborted_r[src];
        for (int dest = 0; dest < NUM_PORTS; dest++) begin
          if (i_install_port == PORT_W'(dest)) begin
            install_ingress   = record_ingress_r[src][dest];
            install_dest_cut  = record_cut_r[src][dest];
            install_cut_cells = record_cut_cells_r[src][dest];
            install_charged   = record_charged_r[src][dest];
          end
        end
      end
      if (flush_src == PORT_W'(src)) begin
        flush_record = record_valid_r[src];
        flush_ended  = record_ended_r[src];
        flush_head   = record_head_r[src];
        flush_length = record_desc_r[src].length;
        for (int dest = 0; dest < NUM_PORTS; dest++) begin
          if (i_flush_port == PORT_W'(dest)) begin
            flush_ingress  = record_ingress_r[src][dest];
            flush_dest_cut = record_cut_r[src][dest];
            flush_charged  = record_charged_r[src][dest];
          end
        end
      end
    end
  end

  always_comb begin
    for (int src = 0; src < NUM_PORTS; src++) begin
      pin_match[src] = i_pin_valid && i_pin_copy.cut_through && (i_pin_copy.src_port == PORT_W'(src)) &&
          record_valid_r[src] && (record_head_r[src] == i_pin_copy.head);
    end
  end

  assign o_writer_end_ready = end_valid && end_complete && !end_ended && (end_head == i_writer_end.head) &&
      !state_pending_r;
  assign accept = i_writer_end_valid && o_writer_end_ready;

  // Look up the record of a head being installed
  // Compare the installed head with every record at once, then select by its source port
  always_comb begin
    for (int src = 0; src < NUM_PORTS; src++) begin
      install_hits[src] = record_valid_r[src] && (record_head_r[src] == i_install_copy.head);
    end
  end

  assign install_match = i_install_copy.cut_through && install_hit;
  assign o_install_bound = install_match && !install_ended;
  assign install_cut = install_match && install_ended && install_dest_cut;

  always_comb begin
    o_install_length = i_install_copy.length;
    o_install_aborted = i_install_copy.aborted;
    o_install_ingress_cells = i_install_copy.ingress_cells;
    o_install_cut = i_install_copy.cut;
    o_install_charged_cells = i_install_copy.charged_cells;
    if (install_match && install_ended) begin
      o_install_length = install_length;
      o_install_aborted = install_aborted;
      o_install_ingress_cells = install_ingress;
    end
    if (install_cut) begin
      o_install_length        = length_t'(install_cut_cells) << CELL_SHIFT;
      o_install_aborted       = 1'b1;
      o_install_cut           = 1'b1;
      o_install_charged_cells = install_charged;
    end
  end

  // Look up the record of a copy that the flush removes. A bound copy owes its
  // charges until the writer ends, and any other copy returns them now: the cells of
  // its length, or the cells it was charged if it was cut.
  assign flush_match = i_flush_copy.cut_through && flush_record && (flush_head == i_flush_copy.head);
  assign o_flush_bound = flush_match && !flush_ended;

  // Count the cells of both candidates ahead of the record match, which arrives last
  assign flush_copy_cells = i_flush_copy.cut ? i_flush_copy.charged_cells : cells_of(
      i_flush_copy.length
  );
  assign flush_record_cells = flush_dest_cut ? flush_charged : cells_of(flush_length);

  always_comb begin
    o_flush_cells         = flush_copy_cells;
    o_flush_ingress_cells = i_flush_copy.ingress_cells;
    if (flush_match && flush_ended) begin
      o_flush_cells         = flush_record_cells;
      o_flush_ingress_cells = flush_ingress;
    end
  end

  // Offer the copies still to fix from registers, leaving out the one offered now
  always_comb begin
    for (int src = 0; src < NUM_PORTS; src++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        fix_candidate[src][dest] = record_valid_r[src] && record_ended_r[src] && record_mask_r[src][dest] &&
            !(fix_valid_r && (fix_src_r == PORT_W'(src)) && (fix_dest_r == PORT_W'(dest)));
      end
    end
  end

  // Find the lowest destination of every source and the lowest source, as one-hot maps,
  // and select the fields by AND-OR. A running search over all pairs formed one long chain.
  always_comb begin
    for (int src = 0; src < NUM_PORTS; src++) begin
      fix_source_any[src] = (fix_candidate[src] != '0);
      fix_dest_pick[src]  = fix_candidate[src] & (~fix_candidate[src] + port_map_t'(1));
    end
    fix_source_pick = fix_source_any & (~fix_source_any + port_map_t'(1));
    fix_found       = (fix_source_any != '0);
  end

  // Select each source's own destination fields
  always_comb begin
    for (int src = 0; src < NUM_PORTS; src++) begin
      fix_source_dest[src]      = '0;
      fix_source_entry[src]     = '0;
      fix_source_ingress[src]   = '0;
      fix_source_cut[src]       = 1'b0;
      fix_source_cut_cells[src] = '0;
      fix_source_charged[src]   = '0;
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        if (fix_dest_pick[src][dest]) begin
          fix_source_dest[src] |= PORT_W'(dest);
          fix_source_entry[src] |= record_entry_r[src][dest];
          fix_source_ingress[src] |= record_ingress_r[src][dest];
          fix_source_cut[src] |= record_cut_r[src][dest];
          fix_source_cut_cells[src] |= record_cut_cells_r[src][dest];
          fix_source_charged[src] |= record_charged_r[src][dest];
        end
      end
    end
  end

  // Build each source's copy, then select the chosen source
  always_comb begin
    for (int src = 0; src < NUM_PORTS; src++) begin
      fix_source_copy[src] = '{
          charged_cells: '0,
          head: record_head_r[src],
          length: record_desc_r[src].length,
          stream: record_desc_r[src].stream,
          src_port: PORT_W'(src),
          cut_through: 1'b1,
          shared: 1'b1,
          aborted: record_aborted_r[src],
          cut: 1'b0,
          ingress_cells: fix_source_ingress[src]
      };
      if (fix_source_cut[src]) begin
        fix_source_copy[src].length        = length_t'(fix_source_cut_cells[src]) << CELL_SHIFT;
        fix_source_copy[src].aborted       = 1'b1;
        fix_source_copy[src].cut           = 1'b1;
        fix_source_copy[src].charged_cells = fix_source_charged[src];
      end
    end
  end

  always_comb begin
    fix_src   = '0;
    fix_dest  = '0;
    fix_entry = '0;
    fix_copy  = '0;
    for (int src = 0; src < NUM_PORTS; src++) begin
      if (fix_source_pick[src]) begin
        fix_src |= PORT_W'(src);
        fix_dest |= fix_source_dest[src];
        fix_entry |= fix_source_entry[src];
        fix_copy |= fix_source_copy[src];
      end
    end
  end

  // Keep the offered fix until it is written. Drop the next one if its copy
  // is installed as a queue head now, because its entry needs no fix then.
  assign fix_keep = fix_valid_r && !i_fix_grant;
  assign fix_next_src = fix_keep ? fix_src_r : fix_src;
  assign fix_next_dest = fix_keep ? fix_dest_r : fix_dest;
  assign fix_installed = i_install_valid && install_match && (install_src == fix_next_src) &&
      (i_install_port == fix_next_dest);
  assign fix_removed = i_flush_valid && flush_match && (flush_src == fix_next_src) &&
      (i_flush_port == fix_next_dest);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_valid_r <= 1'b0;
    end else begin
      fix_valid_r <= (fix_keep || fix_found) && !fix_installed && !fix_removed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!fix_keep) begin
      fix_src_r   <= fix_src;
      fix_dest_r  <= fix_dest;
      fix_entry_r <= fix_entry;
      fix_copy_r  <= fix_copy;
    end
  end

  assign o_fix_valid = fix_valid_r;
  assign o_fix_entry = fix_entry_r;
  assign o_fix_copy  = fix_copy_r;

  // Offer the owed charges of ended records, one a cycle, leaving out the one offered now
  always_comb begin
    for (int src = 0; src < NUM_PORTS; src++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        owed_candidate[src][dest] = record_valid_r[src] && record_ended_r[src] && record_owed_r[src][dest] &&
            !(owed_valid_r && (owed_src_r == PORT_W'(src)) && (owed_dest_r == PORT_W'(dest)));
      end
    end
  end

  // Pick the lowest owed pair as one-hot maps, like the fixes above
  always_comb begin
    for (int src = 0; src < NUM_PORTS; src++) begin
      owed_source_any[src] = (owed_candidate[src] != '0);
      owed_dest_pick[src]  = owed_candidate[src] & (~owed_candidate[src] + port_map_t'(1));
    end
    owed_source_pick = owed_source_any & (~owed_source_any + port_map_t'(1));
    owed_found       = (owed_source_any != '0);
  end

  // Build each source's charge from its lowest owed destination
  always_comb begin
    for (int src = 0; src < NUM_PORTS; src++) begin
      owed_source_dest[src]            = '0;
      owed_source_charge[src]          = '0;
      owed_source_charge[src].src_port = PORT_W'(src);
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        if (owed_dest_pick[src][dest]) begin
          owed_source_dest[src] |= PORT_W'(dest);
          owed_source_charge[src].queue_id |= queue_of(PORT_W'(dest), record_desc_r[src].class_id);
          owed_source_charge[src].cells |= record_cut_r[src][dest] ? record_charged_r[src][dest] :
              cells_of(
              record_desc_r[src].length
          );
          owed_source_charge[src].ingress_cells |= record_ingress_r[src][dest];
        end
      end
    end
  end

  always_comb begin
    owed_src    = '0;
    owed_dest   = '0;
    owed_charge = '0;
    for (int src = 0; src < NUM_PORTS; src++) begin
      if (owed_source_pick[src]) begin
        owed_src |= PORT_W'(src);
        owed_dest |= owed_source_dest[src];
        owed_charge |= owed_source_charge[src];
      end
    end
  end

  // Keep the offer also while it is held for a flush slot
  assign owed_taken = owed_valid_r && i_owed_ready && !i_owed_hold;
  assign owed_keep  = owed_valid_r && !owed_taken;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_valid_r <= 1'b0;
    end else begin
      owed_valid_r <= owed_keep || owed_found;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!owed_keep) begin
      owed_src_r  <= owed_src;
      owed_dest_r <= owed_dest;
      owed_r      <= owed_charge;
    end
  end

  assign o_owed_valid = owed_valid_r && !i_owed_hold;
  assign o_owed       = owed_r;

  // Update records. An owed charge is set a cycle after its copy's end, from a register, because
  // the ends come late from the frame state's arbitration, and a record with a set pending is
  // not freed.
  always_comb begin
    record_complete_nxt = record_complete_r;
    record_ended_nxt    = record_ended_r;
    record_mask_nxt     = record_mask_r;
    record_owed_nxt     = record_owed_r | owed_set_r;
    owed_set_nxt        = '0;
    record_pin_nxt      = record_pin_r;

    // Keep the record of a detached head, whose cached copy may miss the writer end
    for (int src = 0; src < NUM_PORTS; src++) begin
      if (pin_match[src]) begin
        record_pin_nxt[src] = 1'b1;
      end
    end

    if (i_copy_valid) begin
      if (i_copy_first) begin
        record_complete_nxt[i_copy_frame.src_port] = 1'b0;
        record_ended_nxt[i_copy_frame.src_port]    = 1'b0;
        record_mask_nxt[i_copy_frame.src_port]     = '0;
        record_owed_nxt[i_copy_frame.src_port]     = '0;
      end
      if (i_copy_tracked) begin
        record_mask_nxt[i_copy_frame.src_port][i_copy_port] = 1'b1;
      end
      if (i_copy_owed) begin
        owed_set_nxt[i_copy_frame.src_port][i_copy_port] = 1'b1;
      end
      if (i_copy_last) begin
        record_complete_nxt[i_copy_frame.src_port] = 1'b1;
      end
    end

    if (accept) begin
      record_ended_nxt[end_port] = 1'b1;
    end

    if (i_install_valid && install_match) begin
      record_mask_nxt[install_src][i_install_port] = 1'b0;
    end

    if (fix_valid_r && i_fix_grant) begin
      record_mask_nxt[fix_src_r][fix_dest_r] = 1'b0;
    end

    // A removed copy needs no fix, and a bound one owes its charges
    if (i_flush_valid && flush_match) begin
      record_mask_nxt[flush_src][i_flush_port] = 1'b0;
      if (!flush_ended) begin
        owed_set_nxt[flush_src][i_flush_port] = 1'b1;
      end
      record_pin_nxt[flush_src] = 1'b0;
    end

    // A copy that its walker ended owes its charges like a removed one
    for (int src = 0; src < NUM_PORTS; src++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        if (i_walker_cut_valid && (i_walker_cut_src == PORT_W'(src)) && (i_walker_cut_dest == PORT_W'(dest)) &&
            record_valid_r[src] && !record_ended_r[src] && (record_head_r[src] == i_walker_cut_head)) begin
          owed_set_nxt[src][dest] = 1'b1;
        end
      end
    end

    if (owed_taken) begin
      record_owed_nxt[owed_src_r][owed_dest_r] = 1'b0;
    end
  end

  // Free a record once every queued copy has its length and every owed charge is paid. The
  // placement and the flush removal are decided late in the cycle, so their terms enter last.
  // A walker's cut and a removal owe nothing on an ended record, and a placement only blocks
  // the free, because it adds a copy of its own.
  always_comb begin
    for (int src = 0; src < NUM_PORTS; src++) begin
      port_map_t mask_early;
      port_map_t owed_early;
      logic      free_early;

      // Clear the bits that settle early in the cycle
      mask_early = record_mask_r[src];
      owed_early = record_owed_r[src] | owed_set_r[src];
      if (i_install_valid && install_match && (install_src == PORT_W'(src))) begin
        mask_early[i_install_port] = 1'b0;
      end
      if (fix_valid_r && i_fix_grant && (fix_src_r == PORT_W'(src))) begin
        mask_early[fix_dest_r] = 1'b0;
      end
      if (owed_taken && (owed_src_r == PORT_W'(src))) begin
        owed_early[owed_dest_r] = 1'b0;
      end

      // Free with and without the removal offered now
      free_early = record_valid_r[src] && record_ended_r[src] && (owed_early == '0);
      free_plain[src] = free_early && (mask_early == '0) && !(record_pin_r[src] || pin_match[src]);
      free_removed[src] = free_early && flush_match && (flush_src == PORT_W'(src)) &&
          ((mask_early & ~(port_map_t'(1) << i_flush_port)) == '0);
      copy_block[src] = i_copy_valid && (i_copy_frame.src_port == PORT_W'(src)) &&
          (i_copy_first || i_copy_tracked || i_copy_owed);

      // Apply the late terms
      record_free[src] = (free_plain[src] || (i_flush_valid && free_removed[src])) && !copy_block[src];
      record_valid_nxt[src] = (record_valid_r[src] && !record_free[src]) ||
          (i_copy_valid && i_copy_first && (i_copy_frame.src_port == PORT_W'(src)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_valid_r    <= '0;
      record_complete_r <= '0;
      record_ended_r    <= '0;
      record_mask_r     <= '0;
      record_owed_r     <= '0;
      owed_set_r        <= '0;
      record_pin_r      <= '0;
      notify_r          <= 1'b0;
      state_pending_r   <= 1'b0;
    end else begin
      record_valid_r    <= record_valid_nxt;
      record_complete_r <= record_complete_nxt;
      record_ended_r    <= record_ended_nxt;
      record_mask_r     <= record_mask_nxt;
      record_owed_r     <= record_owed_nxt;
      owed_set_r        <= owed_set_nxt;
      record_pin_r      <= record_pin_nxt;
      notify_r          <= accept;
      if (accept) begin
        state_pending_r <= 1'b1;
      end else if (i_state_ready) begin
        state_pending_r <= 1'b0;
      end
    end
  end

  // Store frame fields and entries
  always_ff @(posedge i_clk) begin
    if (i_copy_valid && i_copy_first) begin
      record_head_r[i_copy_frame.src_port] <= i_copy_frame.head;
      record_aborted_r[i_copy_frame.src_port] <= 1'b0;
      record_desc_r[i_copy_frame.src_port] <= '{
          length: i_copy_frame.length,
          class_id: i_copy_frame.class_id,
          color: i_copy_frame.color,
          stream: i_copy_frame.stream,
          src_port: i_copy_frame.src_port,
          epoch: i_copy_frame.epoch
      };
    end
    if (i_copy_valid && i_copy_tracked) begin
      record_entry_r[i_copy_frame.src_port][i_copy_port] <= i_copy_entry;
    end
    if (accept) begin
      record_desc_r[end_port].length <= i_writer_end.length;
      record_aborted_r[end_port] <= i_writer_end.aborted;
      record_ingress_r[end_port] <= i_writer_end.ingress_cells;
      record_cut_r[end_port] <= i_writer_end.cut;
      record_cut_cells_r[end_port] <= i_writer_end.cut_cells;
      record_charged_r[end_port] <= i_writer_end.charged_cells;
      notice_r <= i_writer_end;
    end
  end

  assign o_port_busy_next = record_valid_nxt;
  assign o_notify         = notify_r;
  assign o_notice         = notice_r;
  assign o_state_valid    = state_pending_r;
  assign o_state_head     = notice_r.head;
  assign o_desc_valid     = notify_r;
  assign o_desc_page      = notice_r.head;
  assign o_desc           = notice_desc;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_record_free_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_copy_valid && i_copy_first |-> !record_valid_r[i_copy_frame.src_port])
  else $error("%m: cut-through frame started on a port with a live record");

  a_copy_of_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_copy_valid && !i_copy_first |->
        record_valid_r[i_copy_frame.src_port] && !record_complete_r[i_copy_frame.src_port] &&
        (record_head_r[i_copy_frame.src_port] == i_copy_frame.head))
  else $error("%m: cut-through copy without its record");

  a_end_of_live_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_writer_end_valid && record_valid_r[end_port] && record_complete_r[end_port] &&
        !record_ended_r[end_port] |-> record_head_r[end_port] == i_writer_end.head)
  else $error("%m: writer end does not match the frame of its port");

  a_fix_of_queued_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    fix_valid_r |-> record_valid_r[fix_src_r] && record_ended_r[fix_src_r] && record_mask_r[fix_src_r][fix_dest_r])
  else $error("%m: length fix offered for a copy that needs none");

  a_owed_of_ended_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    owed_valid_r |-> record_valid_r[owed_src_r] && record_ended_r[owed_src_r] &&
        record_owed_r[owed_src_r][owed_dest_r])
  else $error("%m: owed charge offered for a copy that owes none");

  a_owed_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    owed_valid_r && !owed_taken |=> owed_valid_r && $stable(
      owed_r
  ))
  else $error("%m: owed charge changed before it was taken");

  a_flush_owes_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_flush_valid && flush_match && !flush_ended |->
        !record_owed_r[flush_src][i_flush_port] && !owed_set_r[flush_src][i_flush_port])
  else $error("%m: a removed copy owes its charges twice");

  a_walker_cut_of_live_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_walker_cut_valid |-> record_valid_r[i_walker_cut_src] && !record_ended_r[i_walker_cut_src] &&
        (record_head_r[i_walker_cut_src] == i_walker_cut_head) &&
        !record_owed_r[i_walker_cut_src][i_walker_cut_dest] && !owed_set_r[i_walker_cut_src][i_walker_cut_dest])
  else $error("%m: walker cut of a copy whose writer has ended or that owes already");

  a_notify_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) notify_r |=> !notify_r)
  else $error("%m: writer-end notice longer than one cycle");

  // Check the split free against the updated record as a whole
  logic [NUM_PORTS-1:0] free_whole;

  always_comb begin
    for (int src = 0; src < NUM_PORTS; src++) begin
      free_whole[src] = record_valid_r[src] && record_ended_r[src] && (record_mask_nxt[src] == '0) &&
          ((record_owed_nxt[src] | owed_set_nxt[src]) == '0) && !record_pin_nxt[src];
    end
  end

  a_free_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) record_free == free_whole)
  else $error("%m: record free %b differs from the updated records %b", record_free, free_whole);
`endif

endmodule
