// Queue heads, tails, counts and the head fetch

module ism_queue_heads
  import ism_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    // Bound of each port's active cut-through frame, and the writer end held for the records
    input length_t     [NUM_PORTS-1:0] i_writer_limit,
    input logic                        i_end_valid,
    // Only the head, length and cuts of the held end are read
    /* verilator lint_off UNUSEDSIGNAL */
    input writer_end_t                 i_end,
    /* verilator lint_on UNUSEDSIGNAL */

    // Grant
    input logic                    i_grant_valid,
    input logic   [NUM_QUEUES-1:0] i_grant_queues,
    input queue_t                  i_grant_queue,
    input port_t                   i_grant_port,
    input logic                    i_grant_fetch,
    input page_t                   i_grant_entry,

    // Placement of an enqueued copy
    input logic                   i_place_valid,
    input logic  [NUM_QUEUES-1:0] i_place_queues,
    input logic                   i_place_linked,
    input copy_t                  i_place_copy,
    input page_t                  i_place_entry,
    // Empty queue that the copy in the fire stage will head, whether or not it fires now
    input logic  [NUM_QUEUES-1:0] i_place_heading,

    // Writer end notice
    input logic        i_notify,
    // Only the source, head, length and cuts of the notice are read
    /* verilator lint_off UNUSEDSIGNAL */
    input writer_end_t i_notice,
    /* verilator lint_on UNUSEDSIGNAL */

    // Head fetch through the copy store
    output logic  o_fetch_next_valid,
    output page_t o_fetch_next_entry,
    input  page_t i_fetched_next,
    output logic  o_fetch_copy_valid,
    output page_t o_fetch_copy_entry,
    input  copy_t i_fetched_copy,

    // Copy fixes written to the store, which a payload read just before them misses
    input logic  i_fix_write,
    input page_t i_fix_entry,
    input copy_t i_fix_copy,

    // Install lookup in the cut-through records
    output logic        o_install_valid,
    output port_t       o_install_port,
    output copy_t       o_install_copy,
    input  length_t     i_install_length,
    input  logic        i_install_aborted,
    input  logic        i_install_bound,
    input  cell_count_t i_install_ingress_cells,
    input  cell_count_t i_install_charged_cells,
    input  logic        i_install_cut,

    // Entry of a granted copy, back to the pool
    output logic  o_free_valid,
    output page_t o_free_entry,

    // Queue state for grants and placements
    output logic  [NUM_QUEUES-1:0] o_head_ready,
    output logic  [NUM_QUEUES-1:0] o_head_installing,
    output copy_t [NUM_QUEUES-1:0] o_head_copy,
    output logic  [NUM_QUEUES-1:0] o_head_bound,
    output logic  [NUM_QUEUES-1:0] o_head_fetch,
    output page_t [NUM_QUEUES-1:0] o_head_entry,
    output page_t [NUM_QUEUES-1:0] o_tail,
    output logic  [NUM_QUEUES-1:0] o_linked_next,
    output logic  [NUM_QUEUES-1:0] o_single_next,

    // Exports
    output logic    [NUM_QUEUES-1:0] o_q_nonempty,
    output length_t [NUM_QUEUES-1:0] o_q_head_length,
    output logic    [NUM_QUEUES-1:0] o_q_head_bound,

    // Flush: the queue is emptied at the detach and its copies handed over
    input  queue_t                    i_flush_queue,
    input  logic                      i_flush_detach,
    output logic                      o_flush_fetching,
    output logic   [PAGE_COUNT_W-1:0] o_flush_count,
    output page_t                     o_flush_head,
    output copy_t                     o_flush_copy,

    // Free entries and entries held by the flush, read only by the conservation check
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [PAGE_COUNT_W-1:0] i_pool_free_count,
    input logic [PAGE_COUNT_W-1:0] i_flush_entries
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int CELL_SHIFT = $clog2(CELL_BYTES);

  typedef logic [PAGE_COUNT_W-1:0] count_t;

  // Queue state
  count_t [NUM_QUEUES-1:0] count_base_r;
  count_t [NUM_QUEUES-1:0] count_base_nxt;
  logic   [NUM_QUEUES-1:0] placed_r;
  logic   [NUM_QUEUES-1:0] granted_r;
  count_t [NUM_QUEUES-1:0] count;
  logic   [NUM_QUEUES-1:0] count_two;
  logic   [NUM_QUEUES-1:0] linked_r;
  logic   [NUM_QUEUES-1:0] linked_nxt;
  logic   [NUM_QUEUES-1:0] single_r;
  logic   [NUM_QUEUES-1:0] single_nxt;
  page_t  [NUM_QUEUES-1:0] head_r;
  page_t  [NUM_QUEUES-1:0] tail_r;
  copy_t  [NUM_QUEUES-1:0] head_copy_r;
  copy_t  [NUM_QUEUES-1:0] head_copy_nxt;
  logic   [NUM_QUEUES-1:0] head_ready_r;
  logic   [NUM_QUEUES-1:0] head_ready_nxt;
  logic   [NUM_QUEUES-1:0] bound_r;
  logic   [NUM_QUEUES-1:0] bound_nxt;
  logic   [NUM_QUEUES-1:0] installing;
  logic   [NUM_QUEUES-1:0] flush_select;
  logic   [NUM_QUEUES-1:0] detach;

  // Head fetch pipeline
  logic                    f0_valid_r;
  logic                    f0_fetch_r;
  queue_t                  f0_queue_r;
  port_t                   f0_port_r;
  page_t                   f0_entry_r;
  logic                    f1_valid_r;
  logic                    f1_fetch_r;
  queue_t                  f1_queue_r;
  port_t                   f1_port_r;
  page_t                   f1_entry_r;
  logic                    f2_valid_r;
  queue_t                  f2_queue_r;
  port_t                   f2_port_r;
  page_t                   f2_entry_r;
  logic                    f3_valid_r;
  queue_t                  f3_queue_r;
  port_t                   f3_port_r;
  page_t                   f3_entry_r;
  logic                    f4_valid_r;
  queue_t                  f4_queue_r;
  logic   [NUM_QUEUES-1:0] f4_queues_r;
  port_t                   f4_port_r;
  page_t                   f4_entry_r;
  copy_t                   f4_copy_r;
  copy_t                   looked_up_copy;
  logic                    f5_valid_r;
  queue_t                  f5_queue_r;
  logic   [NUM_QUEUES-1:0] f5_queues_r;
  port_t                   f5_port_r;
  page_t                   f5_entry_r;
  copy_t                   f5_copy_r;
  logic                    f5_bound_r;
  logic                    f5_ending;
  copy_t                   installed_copy;
  logic                    installed_bound;

  // Fetch the granted head's successor, then its payload, and register the payload before the
  // install, because the copy store's read leaves no time for the lookup and the head select
  assign o_fetch_next_valid = f0_valid_r && f0_fetch_r;
  assign o_fetch_next_entry = f0_entry_r;
  assign o_fetch_copy_valid = f2_valid_r;
  assign o_fetch_copy_entry = f2_entry_r;
  assign o_install_valid    = f4_valid_r;
  assign o_install_port     = f4_port_r;
  assign o_install_copy     = f4_copy_r;
  assign o_free_valid       = f1_valid_r;
  assign o_free_entry       = f1_entry_r;

  // Give a fetched head the length that its record holds now
  always_comb begin
    looked_up_copy               = f4_copy_r;
    looked_up_copy.length        = i_install_length;
    looked_up_copy.aborted       = i_install_aborted;
    looked_up_copy.ingress_cells = i_install_ingress_cells;
    looked_up_copy.charged_cells = i_install_charged_cells;
    looked_up_copy.cut           = i_install_cut;
  end

  // Install it a cycle after the lookup, because the lookup leaves no time for the head select.
  // A writer end noticed in that cycle is applied to it here, as to the bound heads.
  assign f5_ending = i_notify && f5_bound_r && (f5_copy_r.src_port == i_notice.src_port);

  always_comb begin
    installed_copy  = f5_copy_r;
    installed_bound = f5_bound_r && !f5_ending;
    if (f5_ending) begin
      installed_copy.length  = i_notice.length;
      installed_copy.aborted = i_notice.aborted;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (f5_port_r == PORT_W'(port)) begin
          installed_copy.ingress_cells = i_notice.ingress_cells[port];
          if (i_notice.cut[port]) begin
            installed_copy.length        = length_t'(i_notice.cut_cells[port]) << CELL_SHIFT;
            installed_copy.aborted       = 1'b1;
            installed_copy.cut           = 1'b1;
            installed_copy.charged_cells = i_notice.charged_cells[port];
          end
        end
      end
    end
  end

  assign installing = f5_valid_r ? f5_queues_r : '0;

  // Decode the flushed queue and the detach
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      flush_select[queue] = (i_flush_queue == QUEUE_W'(queue));
      detach[queue]       = i_flush_detach && flush_select[queue];
    end
  end

  // Hand the detached queue's state to the flush. Merge the selected queue with an OR of
  // one-hot terms, so that the select of every queue forms a tree rather than a chain.
  always_comb begin
    o_flush_count = '0;
    o_flush_head  = '0;
    o_flush_copy  = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      o_flush_count |= flush_select[queue] ? count[queue] : '0;
      o_flush_head |= flush_select[queue] ? head_r[queue] : '0;
      o_flush_copy |= flush_select[queue] ? head_copy_r[queue] : '0;
    end
  end

  // A head fetch of the flushed queue must land before the detach
  assign o_flush_fetching = (f0_valid_r && (f0_queue_r == i_flush_queue)) ||
      (f1_valid_r && (f1_queue_r == i_flush_queue)) || (f2_valid_r && (f2_queue_r == i_flush_queue)) ||
      (f3_valid_r && (f3_queue_r == i_flush_queue)) || (f4_valid_r && (f4_queue_r == i_flush_queue)) ||
      (f5_valid_r && (f5_queue_r == i_flush_queue));

  // Apply the grants and placements of the last cycle to the count a cycle late, because
  // both decisions arrive too late for a count adder behind them
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      count[queue] = count_base_r[queue] + count_t'(placed_r[queue]) - count_t'(granted_r[queue]);
      unique case ({
        placed_r[queue], granted_r[queue]
      })
        2'b10:   count_two[queue] = (count_base_r[queue] == count_t'(1));
        2'b01:   count_two[queue] = (count_base_r[queue] == count_t'(3));
        default: count_two[queue] = (count_base_r[queue] == count_t'(2));
      endcase
    end
  end

  // Update the queues
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      logic granted;
      logic placed;
      granted               = i_grant_queues[queue];
      placed                = i_place_valid && i_place_queues[queue];

      count_base_nxt[queue] = count[queue];
      head_ready_nxt[queue] = head_ready_r[queue] && !granted;
      head_copy_nxt[queue]  = head_copy_r[queue];
      bound_nxt[queue]      = bound_r[queue];

      // Give a bound head its final length
      if (i_notify && bound_r[queue] && (head_copy_r[queue].src_port == i_notice.src_port)) begin
        head_copy_nxt[queue].length        = i_notice.length;
        head_copy_nxt[queue].aborted       = i_notice.aborted;
        head_copy_nxt[queue].ingress_cells = i_notice.ingress_cells[queue/NUM_CLASSES];
        bound_nxt[queue]                   = 1'b0;
        if (i_notice.cut[queue/NUM_CLASSES]) begin
          head_copy_nxt[queue].length  = length_t'(i_notice.cut_cells[queue/NUM_CLASSES]) << CELL_SHIFT;
          head_copy_nxt[queue].aborted = 1'b1;
          head_copy_nxt[queue].cut = 1'b1;
          head_copy_nxt[queue].charged_cells = i_notice.charged_cells[queue/NUM_CLASSES];
        end
      end

      // Write the copy that will head an empty queue in every cycle that it waits, so that
      // only the ready flag waits for its fire. The copy and flag of a queue that is not
      // ready are read by no one.
      if (i_place_heading[queue]) begin
        head_copy_nxt[queue] = i_place_copy;
        bound_nxt[queue]     = i_place_copy.cut_through;
      end

      if (placed && !i_place_linked) begin
        head_ready_nxt[queue] = 1'b1;
      end

      if (installing[queue]) begin
        head_copy_nxt[queue]  = installed_copy;
        head_ready_nxt[queue] = 1'b1;
        bound_nxt[queue]      = installed_bound;
      end

      // Empty a detached queue; grants, placements and fetches are held off it then
      if (detach[queue]) begin
        count_base_nxt[queue] = '0;
        head_ready_nxt[queue] = 1'b0;
        bound_nxt[queue]      = 1'b0;
      end
    end
  end

  assign o_head_installing = installing;

  // Keep empty and single flags beside the counts, so the enqueue lookup reads no count
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      logic granted;
      logic placed;
      granted = i_grant_queues[queue];
      placed  = i_place_valid && i_place_queues[queue];
      unique case ({
        placed, granted
      })
        2'b10: begin
          linked_nxt[queue] = 1'b1;
          single_nxt[queue] = !linked_r[queue];
        end
        2'b01: begin
          linked_nxt[queue] = !single_r[queue];
          single_nxt[queue] = count_two[queue];
        end
        default: begin
          linked_nxt[queue] = linked_r[queue];
          single_nxt[queue] = single_r[queue];
        end
      endcase
      if (detach[queue]) begin
        linked_nxt[queue] = 1'b0;
        single_nxt[queue] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_base_r <= '0;
      placed_r     <= '0;
      granted_r    <= '0;
      linked_r     <= '0;
      single_r     <= '0;
      head_ready_r <= '0;
      bound_r      <= '0;
      f0_valid_r   <= 1'b0;
      f1_valid_r   <= 1'b0;
      f2_valid_r   <= 1'b0;
      f3_valid_r   <= 1'b0;
      f4_valid_r   <= 1'b0;
      f5_valid_r   <= 1'b0;
    end else begin
      count_base_r <= count_base_nxt;
      placed_r     <= i_place_valid ? i_place_queues : '0;
      granted_r    <= i_grant_queues;
      linked_r     <= linked_nxt;
      single_r     <= single_nxt;
      head_ready_r <= head_ready_nxt;
      bound_r      <= bound_nxt;
      f0_valid_r   <= i_grant_valid;
      f1_valid_r   <= f0_valid_r;
      f2_valid_r   <= f1_valid_r && f1_fetch_r;
      f3_valid_r   <= f2_valid_r;
      f4_valid_r   <= f3_valid_r;
      f5_valid_r   <= f4_valid_r;
    end
  end

  // Queue pointers and pipeline data
  always_ff @(posedge i_clk) begin
    head_copy_r <= head_copy_nxt;
    f0_fetch_r  <= i_grant_fetch;
    f0_queue_r  <= i_grant_queue;
    f0_port_r   <= i_grant_port;
    f0_entry_r  <= i_grant_entry;
    f1_fetch_r  <= f0_fetch_r;
    f1_queue_r  <= f0_queue_r;
    f1_port_r   <= f0_port_r;
    f1_entry_r  <= f0_entry_r;
    f2_queue_r  <= f1_queue_r;
    f2_port_r   <= f1_port_r;
    f2_entry_r  <= i_fetched_next;
    f3_queue_r  <= f2_queue_r;
    f3_port_r   <= f2_port_r;
    f3_entry_r  <= f2_entry_r;
    f4_queue_r  <= f3_queue_r;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      f4_queues_r[queue] <= (f3_queue_r == QUEUE_W'(queue));
    end
    f4_port_r  <= f3_port_r;
    f4_entry_r <= f3_entry_r;
    // Take a fix written to the entry after its read, which the install lookup no longer sees
    if (f3_valid_r) begin
      f4_copy_r <= (i_fix_write && (i_fix_entry == f3_entry_r)) ? i_fix_copy : i_fetched_copy;
    end
    f5_queue_r  <= f4_queue_r;
    f5_queues_r <= f4_queues_r;
    f5_port_r   <= f4_port_r;
    f5_entry_r  <= f4_entry_r;
    if (f4_valid_r) begin
      f5_copy_r  <= looked_up_copy;
      f5_bound_r <= i_install_bound;
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (i_place_valid && i_place_queues[queue]) begin
        tail_r[queue] <= i_place_entry;
      end
      if (i_place_heading[queue]) begin
        head_r[queue] <= i_place_entry;
      end
    end
    if (f5_valid_r) begin
      head_r[f5_queue_r] <= f5_entry_r;
    end
  end

  assign o_head_ready  = head_ready_r;
  assign o_head_copy   = head_copy_r;
  assign o_head_bound  = bound_r;
  assign o_head_entry  = head_r;
  assign o_tail        = tail_r;
  assign o_linked_next = linked_nxt;
  assign o_single_next = single_nxt;
  assign o_head_fetch  = linked_r & ~single_r;

  // Export the cached head. While the next copy loads after a grant, the cache still holds the
  // granted copy, and its writer end still reaches it, so the export describes that frame.
  // A bound head shows its frame's first-beat maximum. Once the writer end is held for the
  // records or noticed, the port's limit can already be the next frame's, so the final length
  // of the held end or the notice is shown instead.
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      logic  end_held;
      logic  end_noticed;
      port_t dest;
      dest                  = PORT_W'(queue / NUM_CLASSES);
      end_held              = i_end_valid && (i_end.head == head_copy_r[queue].head);
      end_noticed           = i_notify && (i_notice.head == head_copy_r[queue].head);
      o_q_nonempty[queue]   = (count[queue] != '0);
      o_q_head_bound[queue] = linked_r[queue] && bound_r[queue];
      if (bound_r[queue] && end_noticed) begin
        o_q_head_length[queue] = i_notice.cut[dest] ?
            (length_t'(i_notice.cut_cells[dest]) << CELL_SHIFT) : i_notice.length;
      end else if (bound_r[queue] && end_held) begin
        o_q_head_length[queue] = i_end.cut[dest] ? (length_t'(i_end.cut_cells[dest]) << CELL_SHIFT) : i_end.length;
      end else if (bound_r[queue]) begin
        o_q_head_length[queue] = '0;
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (head_copy_r[queue].src_port == PORT_W'(port)) begin
            o_q_head_length[queue] = i_writer_limit[port];
          end
        end
      end else begin
        o_q_head_length[queue] = head_copy_r[queue].length;
      end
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

  a_grant_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_grant_valid |-> (count[i_grant_queue] != '0) && head_ready_r[i_grant_queue])
  else $error("%m: grant of an empty queue");

  a_install_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    f5_valid_r |-> !head_ready_r[f5_queue_r] && (count[f5_queue_r] != '0))
  else $error("%m: head installed twice");

  a_heading_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (i_place_heading & (installing | linked_r)) == '0)
  else $error("%m: copy heading a queue that holds copies or installs a head");

  a_place_into_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_place_valid && !i_place_linked |-> ((head_ready_r & i_place_queues) == '0))
  else $error("%m: new head placed over a cached one");

  a_detach_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_flush_detach |-> !o_flush_fetching && ((i_grant_queues | (i_place_valid ? i_place_queues : '0)) &
        detach) == '0)
  else $error("%m: queue detached under a grant, a placement or a head fetch");

  a_detach_head_cached :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_flush_detach |-> ((head_ready_r & detach) != '0) == (o_flush_count != '0))
  else $error("%m: detached queue without its head cached");

  a_place_one_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_place_valid |-> $onehot(
      i_place_queues
  ))
  else $error("%m: placement into other than one queue");

  a_place_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_place_valid |-> i_place_linked == ((linked_r & i_place_queues) != '0))
  else $error("%m: placement with a stale empty flag");

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue_checks
    a_count_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) count[queue] <= count_t'(NUM_PAGES))
    else $error("%m: queue %0d count overflow", queue);

    a_count_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (linked_r[queue] == (count[queue] != '0)) && (single_r[queue] == (count[queue] == count_t'(1))))
    else $error("%m: queue %0d empty or single flag off its count", queue);

    a_no_grant_and_place_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_grant_queues[queue] && i_place_valid && i_place_queues[queue] |-> !single_r[queue])
    else $error("%m: queue %0d granted its only copy while a copy was linked behind it", queue);
  end

  // Every entry is queued, in flight to the pool or free
  logic [PAGE_COUNT_W+QUEUE_W-1:0] entries_used;

  always_comb begin
    entries_used = (PAGE_COUNT_W + QUEUE_W)'(f0_valid_r) + (PAGE_COUNT_W + QUEUE_W)'(f1_valid_r) +
        (PAGE_COUNT_W + QUEUE_W)'(i_flush_entries);
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      entries_used = entries_used + (PAGE_COUNT_W + QUEUE_W)'(count[queue]);
    end
  end

  a_entries_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    entries_used + (PAGE_COUNT_W + QUEUE_W)'(i_pool_free_count) ==
        (PAGE_COUNT_W + QUEUE_W)'(NUM_PAGES))
  else $error("%m: copy entries lost or duplicated");
`endif

endmodule
