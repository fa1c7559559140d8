// Admission decision and charge loop

module ism_admit_charge
  import ism_pkg::*;
#(
    parameter int THRESHOLD_W = SETTING_W + 7,
    parameter int QUEUE_RELEASE_W = CELL_COUNT_W + 2,
    parameter int PORT_RELEASE_W = CELL_COUNT_W + 4,
    parameter int INGRESS_W = SETTING_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings that the cell is decided under
    input class_profile_t [NUM_CLASSES-1:0]                       i_class_profile,
    input setting_t       [  NUM_PORTS-1:0]                       i_ingress_limit,
    input setting_t       [ NUM_QUEUES-1:0]                       i_reservation,
    input logic           [NUM_CLASSES-1:0][1:0][THRESHOLD_W-1:0] i_threshold,
    input logic                                                   i_backlog,

    // Cell
    input logic      i_cell_valid,
    input port_t     i_cell_port,
    input logic      i_cell_first,
    input logic      i_cell_last,
    input logic      i_cell_discard,
    input logic      i_cell_cut_through,
    input port_map_t i_cell_port_map,
    input class_t    i_cell_class,
    input color_e    i_cell_color,

    // Cut of a cut-through copy, applied from the next cell of its frame
    input logic       i_flush_cut_valid,
    input port_t      i_flush_cut_src,
    input port_t      i_flush_cut_dest,
    input frame_tag_t i_flush_cut_tag,
    input logic       i_flush_cut_lone,

    // Decision
    output logic                         o_decision_valid,
    output port_map_t                    o_copies,
    output port_map_t                    o_refused,
    output drop_reason_e [NUM_PORTS-1:0] o_refused_reason,
    output cell_count_t  [NUM_PORTS-1:0] o_ingress_cells,
    output port_map_t                    o_flush_cut,
    output port_map_t                    o_held,

    // Charges of a copy cut at admission, and the pages of its frame when no paying copy is left
    output logic        o_cut_return_valid,
    output charge_t     o_cut_return,
    output logic        o_cut_pages_valid,
    output cell_count_t o_cut_pages,
    output logic        o_cut_valid,
    output port_t       o_cut_src,
    output port_t       o_cut_dest,
    output cell_count_t o_cut_uncharged,

    // Registered returns of ended copies
    input logic [NUM_QUEUES-1:0][QUEUE_RELEASE_W-1:0] i_queue_release,
    input logic [ NUM_PORTS-1:0][ PORT_RELEASE_W-1:0] i_port_release,

    // Accounts
    output setting_t [NUM_QUEUES-1:0]                o_queue_depth,
    output logic     [ NUM_PORTS-1:0][INGRESS_W-1:0] o_ingress_shared
);

  localparam int COLOR_SELECT_GREEN = 0;
  localparam int COLOR_SELECT_YELLOW = 1;

  typedef logic [INGRESS_W-1:0] ingress_t;
  typedef logic [THRESHOLD_W-1:0] threshold_t;
  typedef logic [CELL_COUNT_W:0] low_t;
  typedef logic [SETTING_W-CELL_COUNT_W-1:0] high_t;

  // Frame context per ingress port
  port_map_t    [ NUM_PORTS-1:0]                live_r;
  port_map_t    [ NUM_PORTS-1:0]                live_nxt;
  port_map_t    [ NUM_PORTS-1:0]                held_r;
  port_map_t    [ NUM_PORTS-1:0]                held_nxt;
  logic         [ NUM_PORTS-1:0]                cut_r;
  logic         [ NUM_PORTS-1:0]                cut_nxt;
  class_t       [ NUM_PORTS-1:0]                class_r;
  class_t       [ NUM_PORTS-1:0]                class_nxt;
  logic         [ NUM_PORTS-1:0]                yellow_r;
  logic         [ NUM_PORTS-1:0]                yellow_nxt;
  cell_count_t  [ NUM_PORTS-1:0][NUM_PORTS-1:0] queue_cells_r;
  cell_count_t  [ NUM_PORTS-1:0][NUM_PORTS-1:0] queue_cells_nxt;
  cell_count_t  [ NUM_PORTS-1:0][NUM_PORTS-1:0] ingress_cells_r;
  cell_count_t  [ NUM_PORTS-1:0][NUM_PORTS-1:0] ingress_cells_nxt;

  // Frame tags and pending flush cuts per ingress port
  frame_tag_t   [ NUM_PORTS-1:0]                tag_r;
  frame_tag_t   [ NUM_PORTS-1:0]                tag_nxt;
  port_map_t    [ NUM_PORTS-1:0]                flush_cut_r;
  port_map_t    [ NUM_PORTS-1:0]                flush_cut_nxt;
  port_map_t                                    port_flush_cut;
  port_map_t                                    cut_now;
  port_map_t                                    cut_out_r;

  // Cut taken now, and its return in the next cycle from the charges it then holds
  logic                                         cut_accept;
  logic                                         cut_pending_r;
  port_t                                        cut_src_r;
  port_t                                        cut_dest_r;
  logic                                         cut_lone_r;
  port_map_t    [ NUM_PORTS-1:0]                paying_r;
  port_map_t    [ NUM_PORTS-1:0]                paying_nxt;
  cell_count_t  [ NUM_PORTS-1:0]                stored_r;
  cell_count_t  [ NUM_PORTS-1:0]                stored_nxt;
  cell_count_t                                  last_stored_prior_r;
  logic                                         last_first_r;
  cell_count_t                                  last_stored_after;
  cell_count_t                                  port_stored;
  cell_count_t                                  cut_cells;
  cell_count_t                                  cut_ingress;
  cell_count_t                                  cut_stored;
  cell_count_t                                  cut_pages;
  class_t                                       cut_class;
  logic                                         cut_orphan;
  logic                                         cut_valid_r;
  port_t                                        cut_out_src_r;
  port_t                                        cut_out_dest_r;
  cell_count_t                                  cut_uncharged_r;

  // Accounts
  setting_t     [NUM_QUEUES-1:0]                depth_r;
  setting_t     [NUM_QUEUES-1:0]                depth_nxt;
  setting_t     [NUM_QUEUES-1:0]                depth_account;
  logic         [NUM_QUEUES-1:0]                depth_credit;
  logic         [NUM_QUEUES-1:0]                depth_refund;
  logic         [NUM_QUEUES-1:0]                last_credit_r;
  logic         [NUM_QUEUES-1:0]                last_debit_r;
  cell_count_t  [ NUM_PORTS-1:0]                last_cells_r;
  port_map_t                                    last_charge_r;
  port_map_t                                    last_report_r;
  cell_count_t  [ NUM_PORTS-1:0]                last_queue_after;
  cell_count_t  [ NUM_PORTS-1:0]                last_ingress_after;
  logic         [NUM_QUEUES-1:0]                queue_below;
  logic         [NUM_QUEUES-1:0][          1:0] queue_under;
  ingress_t     [ NUM_PORTS-1:0]                shared_r;
  ingress_t     [ NUM_PORTS-1:0]                shared_nxt;
  ingress_t     [ NUM_PORTS-1:0]                shared_account;
  logic         [ NUM_PORTS-1:0]                shared_open;

  // Ingress change of the last cell, summed and applied in the cycle after its decision
  logic                                         last_valid_r;
  port_t                                        last_port_r;
  port_map_t                                    last_shared_r;
  port_map_t                                    last_refund_r;
  cell_count_t  [ NUM_PORTS-1:0]                last_prior_r;
  ingress_t                                     last_before_r;
  ingress_t                                     last_before_nxt;
  setting_t                                     last_limit;
  ingress_t                                     last_charged;
  ingress_t                                     last_refunded;
  ingress_t                                     last_after;
  logic                                         last_open;

  // Cell port context, selected by comparing every port
  logic                                         port_cut;
  class_t                                       port_class;
  logic                                         port_yellow;
  logic                                         port_plain_open;
  port_map_t                                    port_live;
  port_map_t                                    port_held;
  cell_count_t  [ NUM_PORTS-1:0]                port_queue_cells;
  cell_count_t  [ NUM_PORTS-1:0]                port_ingress_cells;

  // Cell view
  logic                                         cell_cut;
  class_t                                       cell_class;
  logic                                         cell_yellow;
  logic                                         cell_red;
  logic                                         cell_backlog;
  logic                                         class_scheduled;
  logic                                         class_overflow;
  logic                                         port_open;
  port_map_t                                    candidates;
  port_map_t                                    held;
  cell_count_t  [ NUM_PORTS-1:0]                prior_queue_cells;
  cell_count_t  [ NUM_PORTS-1:0]                prior_ingress_cells;

  // Copies of the cell
  port_map_t                                    copy_below;
  port_map_t                                    copy_under;
  port_map_t                                    take;
  port_map_t                                    refuse;
  port_map_t                                    hold;
  logic                                         cell_stored;
  port_map_t                                    charge;
  port_map_t                                    refund;
  drop_reason_e [ NUM_PORTS-1:0]                reason;
  port_map_t                                    shared_charge;

  // Decision outputs
  logic                                         decision_valid_r;
  port_map_t                                    copies_r;
  port_map_t                                    refused_r;
  port_map_t                                    held_out_r;
  drop_reason_e [ NUM_PORTS-1:0]                reason_r;
  cell_count_t  [ NUM_PORTS-1:0]                report_cells;

  // Count the last cell's charges per copy, written to its port's context in this cycle
  always_comb begin
    last_stored_after = last_stored_prior_r + cell_count_t'(copies_r != '0);
    for (int copy = 0; copy < NUM_PORTS; copy++) begin
      last_queue_after[copy] = last_cells_r[copy] + cell_count_t'(last_charge_r[copy]);
      last_ingress_after[copy] = last_prior_r[copy] + cell_count_t'(last_shared_r[copy]);
      report_cells[copy] = last_report_r[copy] ? last_ingress_after[copy] : '0;
    end
  end

  // Sum the last cell's ingress change from registers. The decisions of this cycle see it through
  // the account and open bit of its port, which keeps the late sum out of the decision's cycle.
  // The account of the last cell's port is selected a cycle ahead, from the next state of the
  // accounts, so the sum starts at a register.
  always_comb begin
    last_before_nxt = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_cell_port == PORT_W'(port)) begin
        last_before_nxt = shared_nxt[port];
      end
    end
  end

  always_comb begin
    last_limit = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (last_port_r == PORT_W'(port)) begin
        last_limit = i_ingress_limit[port];
      end
    end
    last_charged  = '0;
    last_refunded = '0;
    for (int copy = 0; copy < NUM_PORTS; copy++) begin
      last_charged  = last_charged + ingress_t'(last_shared_r[copy]);
      last_refunded = last_refunded + (last_refund_r[copy] ? ingress_t'(last_prior_r[copy]) : '0);
    end
    last_after = last_before_r + last_charged - last_refunded;
    last_open  = last_after < ingress_t'(last_limit);
  end

  // Show every ingress account with the last cell's change, and compare each without it
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      shared_account[port] = shared_r[port];
      shared_open[port]    = shared_r[port] < ingress_t'(i_ingress_limit[port]);
      if (last_valid_r && (last_port_r == PORT_W'(port))) begin
        shared_account[port] = last_after;
      end
    end
  end

  // Select the context of the cell's port, so that no port number reads past the last port
  always_comb begin
    port_cut           = 1'b0;
    port_class         = '0;
    port_yellow        = 1'b0;
    port_plain_open    = 1'b0;
    port_live          = '0;
    port_held          = '0;
    port_queue_cells   = '0;
    port_ingress_cells = '0;
    port_flush_cut     = '0;
    port_stored        = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_cell_port == PORT_W'(port)) begin
        port_flush_cut     = flush_cut_r[port];
        port_stored        = stored_r[port];
        port_cut           = cut_r[port];
        port_class         = class_r[port];
        port_yellow        = yellow_r[port];
        port_plain_open    = shared_open[port];
        port_live          = live_r[port];
        port_held          = held_r[port];
        port_queue_cells   = queue_cells_r[port];
        port_ingress_cells = ingress_cells_r[port];
        if (last_valid_r && (last_port_r == PORT_W'(port))) begin
          port_queue_cells   = last_queue_after;
          port_ingress_cells = last_ingress_after;
          port_stored        = last_stored_after;
        end
      end
    end
  end

  // Take frame attributes from the first cell, later cells reuse them
  always_comb begin
    cell_cut = i_cell_first ? i_cell_cut_through : port_cut;
    cell_class = i_cell_first ? i_cell_class : port_class;
    cell_yellow = i_cell_first ? (i_cell_color == COLOR_YELLOW) : port_yellow;
    cell_red = i_cell_first && (i_cell_color != COLOR_GREEN) && (i_cell_color != COLOR_YELLOW);
    class_scheduled = i_class_profile[cell_class].scheduled;
    class_overflow = i_class_profile[cell_class].overflow;
    cell_backlog = i_cell_first && i_backlog && !class_scheduled;
    port_open = (last_valid_r && (i_cell_port == last_port_r)) ? last_open : port_plain_open;
  end

  // Select the surviving copies, the refused ones still charged, and their charges so far
  always_comb begin
    candidates = '0;
    held = '0;
    if (i_cell_valid) begin
      candidates = i_cell_first ? i_cell_port_map : (port_live & i_cell_port_map);
      held = i_cell_first ? '0 : (port_held & i_cell_port_map);
    end
    for (int copy = 0; copy < NUM_PORTS; copy++) begin
      prior_queue_cells[copy]   = i_cell_first ? '0 : port_queue_cells[copy];
      prior_ingress_cells[copy] = i_cell_first ? '0 : port_ingress_cells[copy];
    end
  end

  // Show every queue depth with the last cell's change, which is kept in registers until the
  // cycle after its decision so that the decision only selects. The change is added over the
  // width of a cell count, and the upper part is taken ready stepped, to keep the carry chain
  // short.
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      low_t  low;
      low_t  low_up;
      low_t  low_down;
      high_t high;

      low                  = {1'b0, depth_r[queue][CELL_COUNT_W-1:0]};
      high                 = depth_r[queue][SETTING_W-1:CELL_COUNT_W];
      low_up               = low + low_t'(1);
      low_down             = low - {1'b0, last_cells_r[queue/NUM_CLASSES]};

      depth_account[queue] = depth_r[queue];
      if (last_credit_r[queue]) begin
        depth_account[queue] = {
          low_up[CELL_COUNT_W] ? high + high_t'(1) : high, low_up[CELL_COUNT_W-1:0]
        };
      end else if (last_debit_r[queue]) begin
        depth_account[queue] = {
          low_down[CELL_COUNT_W] ? high - high_t'(1) : high, low_down[CELL_COUNT_W-1:0]
        };
      end
    end
  end

  // Compare every queue with its reservation and both thresholds of its class, ahead of the
  // class select
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_below[queue] = depth_account[queue] < i_reservation[queue];
      queue_under[queue][COLOR_SELECT_GREEN] =
          threshold_t'(depth_account[queue]) < i_threshold[queue%NUM_CLASSES][COLOR_SELECT_GREEN];
      queue_under[queue][COLOR_SELECT_YELLOW] =
          threshold_t'(depth_account[queue]) < i_threshold[queue%NUM_CLASSES][COLOR_SELECT_YELLOW];
    end
  end

  // Decide every copy against its queue
  always_comb begin
    for (int copy = 0; copy < NUM_PORTS; copy++) begin
      logic                        admit;
      logic                        shared_ok;
      logic [NUM_CLASSES-1:0]      own_below;
      logic [NUM_CLASSES-1:0][1:0] own_under;

      // Select among the copy's own queues, so that the class index stays within them
      own_below = queue_below[copy*NUM_CLASSES+:NUM_CLASSES];
      own_under = queue_under[copy*NUM_CLASSES+:NUM_CLASSES];
      copy_below[copy] = own_below[cell_class];
      copy_under[copy] = own_under[cell_class][cell_yellow?COLOR_SELECT_YELLOW : COLOR_SELECT_GREEN];

      shared_ok = copy_under[copy] && port_open && (!class_scheduled || class_overflow);
      admit = !cell_red && ((class_scheduled && copy_below[copy]) || (!cell_backlog && shared_ok));
      // A cut copy is neither taken nor refused, and keeps its charges for its writer end
      cut_now[copy] = (candidates[copy] || held[copy]) && !i_cell_first && cell_cut &&
          port_flush_cut[copy];
      take[copy] = candidates[copy] && !cut_now[copy] && !i_cell_discard && admit;
      refuse[copy] = candidates[copy] && !cut_now[copy] && !i_cell_discard && !admit;

      // A queued cut-through copy stays held from its refused cell until it is cut
      hold[copy] = (held[copy] && !cut_now[copy] && !i_cell_discard) ||
          (refuse[copy] && cell_cut && !i_cell_first);

      // Store-and-forward copies that end here hand back what they hold
      refund[copy] = !cell_cut && candidates[copy] && (refuse[copy] || i_cell_discard);

      if (cell_red) begin
        reason[copy] = DROP_RED;
      end else if (cell_backlog) begin
        reason[copy] = DROP_BACKLOG;
      end else if (!copy_under[copy] || (class_scheduled && !class_overflow)) begin
        reason[copy] = DROP_THRESHOLD;
      end else begin
        reason[copy] = DROP_INGRESS_LIMIT;
      end

    end
  end

  // Charge a held copy only for a cell that the writer stores. A later cell that no copy takes
  // is not stored, and neither is the rest of its frame.
  always_comb begin
    cell_stored = take != '0;
    for (int copy = 0; copy < NUM_PORTS; copy++) begin
      charge[copy] = take[copy] || (hold[copy] && cell_stored);
    end
  end

  // Keep the copies that change the ingress account
  always_comb begin
    for (int copy = 0; copy < NUM_PORTS; copy++) begin
      shared_charge[copy] = charge[copy] && !copy_below[copy];
    end
  end

  // Mark the queues that the cell charges or refunds
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      logic hit;
      hit = i_cell_valid && (cell_class == class_t'(queue % NUM_CLASSES));
      depth_credit[queue] = hit && charge[queue/NUM_CLASSES];
      depth_refund[queue] = hit && refund[queue/NUM_CLASSES];
    end
  end

  // Update queue depths with the returns and the last cell's change
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      depth_nxt[queue] = depth_account[queue] - setting_t'(i_queue_release[queue]);
    end
  end

  // Update ingress accounts with the returns and the last cell's change
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      shared_nxt[port] = shared_account[port] - ingress_t'(i_port_release[port]);
    end
  end

  // Count frames per port, and hold a flush cut for the next cell of the frame it names. A cut
  // that meets the first cell of a later frame comes too late and is dropped.
  always_comb begin
    tag_nxt = tag_r;
    flush_cut_nxt = flush_cut_r;
    cut_accept = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic hit;
      logic request;
      hit = i_cell_valid && (i_cell_port == PORT_W'(port));
      request = i_flush_cut_valid && (i_flush_cut_src == PORT_W'(port)) && (tag_r[port] == i_flush_cut_tag) &&
          !(hit && i_cell_first);
      if (hit) begin
        flush_cut_nxt[port] = '0;
        if (i_cell_first) begin
          tag_nxt[port] = tag_r[port] + FRAME_TAG_W'(1);
        end
      end
      if (request) begin
        for (int dest = 0; dest < NUM_PORTS; dest++) begin
          if ((i_flush_cut_dest == PORT_W'(dest)) &&
              (live_r[port][dest] || held_r[port][dest])) begin
            flush_cut_nxt[port][dest] = 1'b1;
            cut_accept = 1'b1;
          end
        end
      end
    end
  end

  // Keep the frame context of the cell's port
  always_comb begin
    live_nxt = live_r;
    held_nxt = held_r;
    cut_nxt = cut_r;
    class_nxt = class_r;
    yellow_nxt = yellow_r;
    queue_cells_nxt = queue_cells_r;
    ingress_cells_nxt = ingress_cells_r;
    stored_nxt = stored_r;
    if (last_valid_r) begin
      queue_cells_nxt[last_port_r]   = last_queue_after;
      ingress_cells_nxt[last_port_r] = last_ingress_after;
      stored_nxt[last_port_r]        = last_stored_after;
    end
    if (i_cell_valid) begin
      live_nxt[i_cell_port] = (i_cell_last || i_cell_discard) ? '0 : take;
      held_nxt[i_cell_port] = (i_cell_last || i_cell_discard) ? '0 : hold;
      cut_nxt[i_cell_port] = cell_cut;
      class_nxt[i_cell_port] = cell_class;
      yellow_nxt[i_cell_port] = cell_yellow;
    end
  end

  // Keep the copies that still pay for the frame of each port, which a refusal keeps and a cut
  // taken at admission drops, also after the frame's last cell. The copies of a first cell are
  // taken from the decision register, to keep the charge loop's load down.
  always_comb begin
    paying_nxt = paying_r;
    if (last_valid_r && last_first_r) begin
      paying_nxt[last_port_r] = copies_r;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        if (cut_accept && (i_flush_cut_src == PORT_W'(port)) && (i_flush_cut_dest == PORT_W'(dest))) begin
          paying_nxt[port][dest] = 1'b0;
        end
      end
    end
  end

  // Select the charges of the copy cut in the last cycle, with the last cell's change, and the
  // pages of its frame, which become uncharged when it was the last copy that paid for them
  always_comb begin
    cut_cells   = '0;
    cut_ingress = '0;
    cut_stored  = '0;
    cut_class   = '0;
    cut_orphan  = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (cut_src_r == PORT_W'(port)) begin
        cut_stored = stored_r[port];
        cut_class  = class_r[port];
        cut_orphan = (paying_r[port] == '0);
        for (int dest = 0; dest < NUM_PORTS; dest++) begin
          if (cut_dest_r == PORT_W'(dest)) begin
            cut_cells   = queue_cells_r[port][dest];
            cut_ingress = ingress_cells_r[port][dest];
          end
        end
      end
    end
    if (last_valid_r && (last_port_r == cut_src_r)) begin
      cut_stored = last_stored_after;
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        if (cut_dest_r == PORT_W'(dest)) begin
          cut_cells   = last_queue_after[dest];
          cut_ingress = last_ingress_after[dest];
        end
      end
    end
  end

  assign o_cut_return_valid = cut_pending_r;
  assign o_cut_return = '{
          queue_id: queue_of(cut_dest_r, cut_class),
          src_port: cut_src_r,
          cells: cut_cells,
          ingress_cells: cut_ingress
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_pending_r <= 1'b0;
      cut_valid_r   <= 1'b0;
      paying_r      <= '0;
      stored_r      <= '0;
    end else begin
      cut_pending_r <= cut_accept;
      cut_valid_r   <= cut_pending_r;
      paying_r      <= paying_nxt;
      stored_r      <= stored_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    cut_src_r           <= i_flush_cut_src;
    cut_dest_r          <= i_flush_cut_dest;
    cut_lone_r          <= i_flush_cut_lone;
    last_stored_prior_r <= i_cell_first ? '0 : port_stored;
    last_first_r        <= i_cell_first;
    cut_out_src_r       <= cut_src_r;
    cut_out_dest_r      <= cut_dest_r;
    cut_uncharged_r     <= cut_orphan ? cut_pages : '0;
  end

  // A lone walker freed the pages it read and counts those it left behind a broken chain, so its
  // cut leaves only the head page uncharged
  assign cut_pages         = cut_lone_r ? cell_count_t'(1) : cut_stored;
  assign o_cut_pages_valid = cut_pending_r && cut_orphan;
  assign o_cut_pages       = cut_pages;

  assign o_cut_valid       = cut_valid_r;
  assign o_cut_src         = cut_out_src_r;
  assign o_cut_dest        = cut_out_dest_r;
  assign o_cut_uncharged   = cut_uncharged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      held_r <= '0;
      tag_r <= '0;
      flush_cut_r <= '0;
      cut_out_r <= '0;
      cut_r <= '0;
      class_r <= '0;
      yellow_r <= '0;
      queue_cells_r <= '0;
      ingress_cells_r <= '0;
      depth_r <= '0;
      last_credit_r <= '0;
      last_debit_r <= '0;
      last_cells_r <= '0;
      last_charge_r <= '0;
      last_report_r <= '0;
      shared_r <= '0;
      last_valid_r <= 1'b0;
      last_port_r <= '0;
      last_before_r <= '0;
      last_shared_r <= '0;
      last_refund_r <= '0;
      last_prior_r <= '0;
      decision_valid_r <= 1'b0;
      copies_r <= '0;
      refused_r <= '0;
      held_out_r <= '0;
      reason_r <= {NUM_PORTS{DROP_THRESHOLD}};
    end else begin
      live_r <= live_nxt;
      held_r <= held_nxt;
      tag_r <= tag_nxt;
      flush_cut_r <= flush_cut_nxt;
      cut_out_r <= cut_now;
      cut_r <= cut_nxt;
      class_r <= class_nxt;
      yellow_r <= yellow_nxt;
      queue_cells_r <= queue_cells_nxt;
      ingress_cells_r <= ingress_cells_nxt;
      depth_r <= depth_nxt;
      last_credit_r <= depth_credit;
      last_debit_r <= depth_refund;
      last_cells_r <= prior_queue_cells;
      last_charge_r <= charge;
      last_report_r <= candidates | held;
      shared_r <= shared_nxt;
      last_valid_r <= i_cell_valid;
      last_port_r <= i_cell_port;
      last_before_r <= last_before_nxt;
      last_shared_r <= shared_charge;
      last_refund_r <= refund;
      last_prior_r <= prior_ingress_cells;
      decision_valid_r <= i_cell_valid;
      copies_r <= take;
      refused_r <= refuse;
      held_out_r <= hold & charge;
      for (int copy = 0; copy < NUM_PORTS; copy++) begin
        reason_r[copy] <= refuse[copy] ? reason[copy] : DROP_THRESHOLD;
      end
    end
  end

  assign o_decision_valid = decision_valid_r;
  assign o_copies = copies_r;
  assign o_refused = refused_r;
  assign o_refused_reason = reason_r;
  assign o_ingress_cells = report_cells;
  assign o_flush_cut = cut_out_r;
  assign o_held = held_out_r;
  assign o_queue_depth = depth_account;
  assign o_ingress_shared = shared_account;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  typedef logic [SETTING_W+1:0] depth_wide_t;
  typedef logic [INGRESS_W+1:0] shared_wide_t;

  logic         [NUM_QUEUES-1:0] depth_underflow;
  logic         [NUM_QUEUES-1:0] depth_overflow;
  logic         [ NUM_PORTS-1:0] shared_underflow;
  logic         [ NUM_PORTS-1:0] shared_overflow;
  depth_wide_t                   depth_gain;
  depth_wide_t                   depth_loss;
  shared_wide_t                  shared_gain;
  shared_wide_t                  shared_loss;

  // Widen every account update, so that a wrap shows
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      depth_gain = depth_wide_t'(depth_r[queue]) + depth_wide_t'(last_credit_r[queue]);
      depth_loss = depth_wide_t'(i_queue_release[queue]);
      if (last_debit_r[queue]) begin
        depth_loss = depth_loss + depth_wide_t'(last_cells_r[queue/NUM_CLASSES]);
      end
      depth_underflow[queue] = depth_gain < depth_loss;
      depth_overflow[queue]  = depth_gain > depth_loss + depth_wide_t'({SETTING_W{1'b1}});
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic hit;
      hit = last_valid_r && (last_port_r == PORT_W'(port));
      shared_gain = shared_wide_t'(shared_r[port]) + (hit ? shared_wide_t'(last_charged) : '0);
      shared_loss = shared_wide_t'(i_port_release[port]) + (hit ? shared_wide_t'(last_refunded) : '0);
      shared_underflow[port] = shared_gain < shared_loss;
      shared_overflow[port] = shared_gain > shared_loss + shared_wide_t'({INGRESS_W{1'b1}});
    end
  end

  a_port_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_cell_valid |-> int'(i_cell_port) < NUM_PORTS)
  else $error("%m: cell from a port outside the build");

  a_last_before :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      last_valid_r |-> last_before_r == shared_r[last_port_r])
  else $error("%m: account of the last cell's port selected ahead differs from the account");

  a_depth_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) depth_underflow == '0)
  else $error("%m: queue depth returned below zero");

  a_depth_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) depth_overflow == '0)
  else $error("%m: queue depth overflow");

  a_shared_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) shared_underflow == '0)
  else $error("%m: ingress shared count returned below zero");

  a_shared_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) shared_overflow == '0)
  else $error("%m: ingress shared count overflow");

  a_decision_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_decision_valid == $past(
      i_cell_valid
  ))
  else $error("%m: decision not one cycle after its request");

  a_take_or_refuse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) (copies_r & refused_r) == '0)
  else $error("%m: a copy both taken and refused");

  a_refused_survivor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (refuse & ~candidates) == '0 && (take & ~candidates) == '0)
  else $error("%m: a decision for a copy that no longer survives");

  a_cut_of_queued_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      ((cut_now & (take | refuse | hold)) == '0) && ((cut_now & ~(candidates | held)) == '0))
  else $error("%m: a cut of a copy that is taken, refused, charged or gone");

  a_credit_or_refund :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) (depth_credit & depth_refund) == '0)
  else $error("%m: a queue both charged and refunded by one cell");

  // Check every port's context, since the cell's port number is not valid between cells
  logic live_and_held;

  always_comb begin
    live_and_held = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      live_and_held |= (live_r[port] & held_r[port]) != '0;
    end
  end

  a_held_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !live_and_held && ((take & hold) == '0))
  else $error("%m: a copy both decided and held on charge");

  // Track the copies whose charges came back at a cut, until their port's next frame
  port_map_t [NUM_PORTS-1:0] returned_r;
  logic                      charged_after_cut;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      returned_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_cell_valid && i_cell_first && (i_cell_port == PORT_W'(port))) begin
          returned_r[port] <= '0;
        end
        for (int dest = 0; dest < NUM_PORTS; dest++) begin
          if (cut_accept && (i_flush_cut_src == PORT_W'(port)) && (i_flush_cut_dest == PORT_W'(dest))) begin
            returned_r[port][dest] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    charged_after_cut = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_cell_valid && !i_cell_first && (i_cell_port == PORT_W'(port))) begin
        charged_after_cut = (charge & returned_r[port]) != '0;
      end
    end
  end

  a_cut_returned_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      cut_accept |-> !returned_r[i_flush_cut_src][i_flush_cut_dest])
  else $error("%m: charges of the copy to port %0d returned at a second cut", i_flush_cut_dest);

  a_no_charge_after_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !charged_after_cut)
  else $error("%m: a copy charged after its charges came back at its cut");

  a_cut_return_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      cut_pending_r |-> (cut_cells != '0) && (cut_stored != '0))
  else $error("%m: a cut copy returned no cell");

  a_frame_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_cell_valid && i_cell_first |-> (live_r[i_cell_port] | held_r[i_cell_port]) == '0)
  else $error("%m: a frame started before the previous frame of its port ended");
`endif

endmodule
