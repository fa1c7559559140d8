// Invariant checker and access counters, bound into ism_top

module ism_tb_checker
  import ism_pkg::*;
#(
  parameter int FREE_SOURCES = NUM_FREE_SOURCES
) (
  input logic i_clk,
  input logic i_rst_n,

  // Page traffic
  input logic                                      i_alloc_valid,
  input bank_t                                     i_alloc_bank,
  input index_t [NUM_BANKS-1:0]                    i_alloc_index,
  input logic   [FREE_SOURCES-1:0]                 i_free_valid,
  input logic   [FREE_SOURCES-1:0]                 i_free_ready,
  input page_t  [FREE_SOURCES-1:0]                 i_free_page,
  input logic   [PAGE_COUNT_W-1:0]                 i_free_count,
  input logic                                      i_bank_write_valid,
  input page_t                                     i_bank_write_page,
  input logic   [NUM_PORTS-1:0]                    i_read_valid,
  input logic   [NUM_PORTS-1:0]                    i_read_ready,
  input page_t  [NUM_PORTS-1:0]                    i_read_page,
  input logic   [NUM_BANKS-1:0]                    i_link_access_valid,
  input logic   [NUM_BANKS-1:0][2:0]               i_link_access_kind,
  input logic   [NUM_BANKS-1:0]                    i_bank_awake,
  input logic   [NUM_BANKS-1:0]                    i_alloc_available,
  input logic                                      i_alloc_stall,
  input logic   [NUM_BANKS-1:0]                    i_bank_rebuilding,

  // Ports that must be closed around a core reset
  input logic [NUM_PORTS-1:0]                i_rx_tvalid,
  input logic [NUM_PORTS-1:0]                i_rx_tready,
  input logic [NUM_PORTS-1:0]                i_tx_tvalid,
  input logic [NUM_PORTS-1:0]                i_tx_tready,
  input logic [NUM_PORTS-1:0][   BEAT_W-1:0] i_tx_tdata,
  input logic [NUM_PORTS-1:0][   KEEP_W-1:0] i_tx_tkeep,
  input logic [NUM_PORTS-1:0]                i_tx_tlast,
  input logic [NUM_PORTS-1:0][TX_USER_W-1:0] i_tx_tuser,
  input logic [NUM_PORTS-1:0]                i_deq_valid,
  input logic [NUM_PORTS-1:0]                i_deq_ready,
  input logic [NUM_QUEUES-1:0]               i_q_nonempty,
  input logic [NUM_PORTS-1:0]                i_walk_valid,

  // Other control outputs, which must be known once the ports open
  input logic i_irq,
  input logic i_presetn,
  input logic i_pready,
  input logic i_pslverr,

  // Charge returns at admission, the queue unit's sources of them, and the release counts
  input logic [NUM_PORTS-1:0] i_return_valid_at_admit,
  input logic                 i_queue_return_valid,
  input logic                 i_drop_return,
  input page_t                i_drop_head,
  input logic                 i_flush_return,
  input page_t                i_flush_head,
  input logic                 i_writer_end_notify,
  input page_t                i_writer_end_head,
  input logic [1:0]           i_count_lane_valid,
  input logic [1:0]           i_count_lane_head_only,
  input page_t [1:0]          i_count_lane_head,
  input stamp_t [1:0]         i_count_lane_stamp,
  input stamp_t               i_queue_cycle
);

  localparam int CLOSED_EDGES = INIT_CYCLES + 2;
  localparam int OPEN_CHECK_EDGE = CLOSED_EDGES + 2;
  localparam int ALLOCATED_W = PAGE_COUNT_W + 1;

  // Start checking once the first reset has passed the synchronizer, whatever the random start state
  logic [1:0] reset_edges_r;
  logic       power_up_check;

  initial begin
    reset_edges_r  = '0;
    power_up_check = !$test$plusargs("ism_tb_no_power_up_check");
  end

  logic [1:0] sync_r;
  logic       core_rst_n;
  logic [5:0] edge_r;
  logic [5:0] edge_number;
  logic       seen_reset;
  logic       checking;
  logic       closed;

  // Plain always, because the count also has an initial value
  always @(posedge i_clk) begin
    if (!i_rst_n && reset_edges_r != 2'd3) reset_edges_r <= reset_edges_r + 2'd1;
  end

  // The core reset asserts at once, as the synchronizer does, so a pulse between two edges is seen, and releases
  // two edges later
  always_ff @(posedge i_clk or negedge i_rst_n) begin
    if (!i_rst_n) begin
      sync_r <= 2'b00;
      edge_r <= '0;
    end else begin
      sync_r <= {sync_r[0], 1'b1};
      if (edge_r != '1) edge_r <= edge_r + 6'd1;
    end
  end

  assign core_rst_n  = sync_r[1] && i_rst_n;
  assign edge_number = i_rst_n ? ((edge_r == '1) ? edge_r : edge_r + 6'd1) : '0;
  assign seen_reset  = (reset_edges_r == 2'd3) || (power_up_check && (reset_edges_r != 2'd0 || !i_rst_n));
  assign checking    = (reset_edges_r == 2'd3) && core_rst_n;
  assign closed      = !i_rst_n || (edge_number <= 6'(CLOSED_EDGES));

  // Page events of this edge
  page_t alloc_page;
  logic [FREE_SOURCES-1:0] free_taken;
  logic [NUM_PORTS-1:0] read_taken;
  logic [ALLOCATED_W-1:0] frees_now;

  assign alloc_page = {i_alloc_bank, i_alloc_index[i_alloc_bank]};
  assign free_taken = i_free_valid & i_free_ready;
  assign read_taken = i_read_valid & i_read_ready;

  always_comb begin
    frees_now = '0;
    for (int source = 0; source < FREE_SOURCES; source++) begin
      frees_now += ALLOCATED_W'(free_taken[source]);
    end
  end

  // Live pages and their count
  logic [NUM_PAGES-1:0]   live_r;
  logic [ALLOCATED_W-1:0] allocated_r;

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      /* verilator lint_off WIDTHCONCAT */
      // The large build has 32,768 pages, above the default replication limit
      live_r      <= '0;
      /* verilator lint_on WIDTHCONCAT */
      allocated_r <= '0;
    end else begin
      for (int source = 0; source < FREE_SOURCES; source++) begin
        if (free_taken[source]) live_r[i_free_page[source]] <= 1'b0;
      end
      if (i_alloc_valid) live_r[alloc_page] <= 1'b1;
      allocated_r <= allocated_r + ALLOCATED_W'(i_alloc_valid) - frees_now;
    end
  end

  // Access counters, read by the tests as differences over a window
  logic [31:0] cycles_r;
  logic [31:0] writes_r;
  logic [31:0] allocs_r;
  logic [31:0] frees_r;
  logic [31:0] awake_sum_r;
  logic [31:0] dry_stall_r;
  logic [NUM_PORTS-1:0][31:0] reads_r;
  logic [7:0][31:0] links_r;
  logic [NUM_BANKS-1:0][31:0] bank_writes_r;

  logic [7:0][31:0] links_now;
  logic [31:0] awake_now;

  always_comb begin
    links_now = '0;
    awake_now = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (i_link_access_valid[bank]) links_now[i_link_access_kind[bank]] += 32'd1;
      awake_now += 32'(i_bank_awake[bank]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      cycles_r    <= '0;
      writes_r    <= '0;
      allocs_r    <= '0;
      frees_r     <= '0;
      awake_sum_r <= '0;
      dry_stall_r <= '0;
      reads_r     <= '0;
      links_r     <= '0;
      bank_writes_r <= '0;
    end else begin
      cycles_r    <= cycles_r + 32'd1;
      writes_r    <= writes_r + 32'(i_bank_write_valid);
      allocs_r    <= allocs_r + 32'(i_alloc_valid);
      frees_r     <= frees_r + 32'(frees_now);
      awake_sum_r <= awake_sum_r + awake_now;
      dry_stall_r <= dry_stall_r + 32'(i_alloc_stall && (i_alloc_available == '0));
      for (int port = 0; port < NUM_PORTS; port++) begin
        reads_r[port] <= reads_r[port] + 32'(read_taken[port]);
      end
      if (i_bank_write_valid) begin
        bank_writes_r[page_bank(i_bank_write_page)] <= bank_writes_r[page_bank(i_bank_write_page)] + 32'd1;
      end
      for (int kind = 0; kind < 8; kind++) begin
        links_r[kind] <= links_r[kind] + links_now[kind];
      end
    end
  end

  // Grants not yet handed to their walker, and the grants of the last edge
  logic [NUM_PORTS-1:0][1:0] walk_pending_r;
  logic [NUM_PORTS-1:0]      granted_r;
  logic [NUM_PORTS-1:0]      granted;
  logic [NUM_PORTS-1:0][1:0] walk_pending_nxt;

  assign granted = i_deq_valid & i_deq_ready;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      walk_pending_nxt[port] = walk_pending_r[port] + 2'(granted[port]) - 2'(i_walk_valid[port]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!core_rst_n || !i_rst_n) begin
      walk_pending_r <= '0;
      granted_r      <= '0;
    end else begin
      walk_pending_r <= walk_pending_nxt;
      granted_r      <= granted;
    end
  end

  // Offered egress beats of the last edge
  logic [NUM_PORTS-1:0]                held_r;
  logic [NUM_PORTS-1:0][   BEAT_W-1:0] held_data_r;
  logic [NUM_PORTS-1:0][   KEEP_W-1:0] held_keep_r;
  logic [NUM_PORTS-1:0]                held_last_r;
  logic [NUM_PORTS-1:0][TX_USER_W-1:0] held_user_r;

  always_ff @(posedge i_clk) begin
    held_r      <= i_tx_tvalid & ~i_tx_tready & {NUM_PORTS{i_rst_n}};
    held_data_r <= i_tx_tdata;
    held_keep_r <= i_tx_tkeep;
    held_last_r <= i_tx_tlast;
    held_user_r <= i_tx_tuser;
  end

  // Third invariant in the form a testbench can check from its model: pages of frames with a queued copy and
  // reserved pages not yet used, both kept by the testbench, which also turns the check on
  logic        reserve_check;
  logic [31:0] reserve_charged;
  logic [31:0] reserve_unused;

  initial begin
    reserve_check   = 1'b0;
    reserve_charged = '0;
    reserve_unused  = '0;
  end

  // Hold the page sum off while a cut list is rebuilt and for a few cycles after, because the
  // specification lets the sum differ for such a bank until its rebuild ends
  localparam int REBUILD_SETTLE = 8;

  logic [3:0] rebuild_settle_r;

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      rebuild_settle_r <= '0;
    end else if (i_bank_rebuilding != '0) begin
      rebuild_settle_r <= 4'(REBUILD_SETTLE);
    end else if (rebuild_settle_r != '0) begin
      rebuild_settle_r <= rebuild_settle_r - 4'd1;
    end
  end

  // Invariants, as plain checks because the testbench holds assertions off until the first reset
  always_ff @(posedge i_clk) begin
    if (checking) begin
      if (i_bank_rebuilding == '0 && rebuild_settle_r == '0 &&
          32'(i_free_count) + 32'(allocated_r) != 32'(NUM_PAGES))
        $error("free_count %0d + allocated %0d != %0d", i_free_count, allocated_r, NUM_PAGES);

      if (reserve_check && 33'(reserve_charged) + 33'(reserve_unused) > 33'(NUM_PAGES))
        $error("%0d pages of frames with a queued copy leave less than the %0d reserved pages not yet used",
               reserve_charged, reserve_unused);

      if (i_alloc_valid && live_r[alloc_page])
        $error("page 0x%0h allocated while live", alloc_page);

      for (int source = 0; source < FREE_SOURCES; source++) begin
        if (free_taken[source] && !live_r[i_free_page[source]])
          $error("page 0x%0h freed by source %0d while free", i_free_page[source], source);
        for (int other = source + 1; other < FREE_SOURCES; other++) begin
          if (free_taken[source] && free_taken[other] && i_free_page[other] == i_free_page[source])
            $error("page 0x%0h freed by sources %0d and %0d at once", i_free_page[source], source, other);
        end
      end

      if (i_bank_write_valid && !live_r[i_bank_write_page] && !(i_alloc_valid && alloc_page == i_bank_write_page))
        $error("data write of free page 0x%0h", i_bank_write_page);

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (read_taken[port] && !live_r[i_read_page[port]])
          $error("port %0d reads free page 0x%0h", port, i_read_page[port]);
      end

      // One walk_valid pulse per grant, at most 2 cycles after it
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_walk_valid[port] && walk_pending_r[port] == 2'd0 && !granted[port])
          $error("port %0d: walk_valid without a grant", port);
        if (32'(walk_pending_nxt[port]) > 32'(granted[port]) + 32'(granted_r[port]))
          $error("port %0d: grant not handed to the walker within 2 cycles", port);
      end
    end
  end

  // Closed ports during reset and initialization, open soon after
  always_ff @(posedge i_clk) begin
    if (seen_reset && closed && !((i_rx_tready == '0) && (i_tx_tvalid == '0)
                                    && ((i_deq_ready & i_deq_valid) == '0) && (i_q_nonempty == '0)))
      $error("port open at edge %0d of reset: rx_tready 0x%0h tx_tvalid 0x%0h granted 0x%0h q_nonempty 0x%0h",
             edge_number, i_rx_tready, i_tx_tvalid, i_deq_ready & i_deq_valid, i_q_nonempty);

    if (seen_reset && edge_number == 6'(OPEN_CHECK_EDGE) && i_rx_tready != '1)
      $error("rx tready 0x%0h at edge %0d after reset", i_rx_tready, edge_number);

    // Unknown values are allowed before and during reset and the initialization, not once the ports open
    if (seen_reset && !closed && $isunknown({i_rx_tready, i_tx_tvalid, i_deq_ready, i_q_nonempty, i_irq}))
      $error("unknown control output at edge %0d: rx_tready %b tx_tvalid %b deq_ready %b q_nonempty %b irq %b",
             edge_number, i_rx_tready, i_tx_tvalid, i_deq_ready, i_q_nonempty, i_irq);

    if (seen_reset && !closed && i_presetn && $isunknown({i_pready, i_pslverr}))
      $error("unknown APB output at edge %0d: pready %b pslverr %b", edge_number, i_pready, i_pslverr);

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (seen_reset && !closed && i_tx_tvalid[port] && $isunknown(i_tx_tlast[port]))
        $error("egress port %0d offers a beat with unknown tlast at edge %0d", port, edge_number);
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (seen_reset && i_rst_n && held_r[port]
          && !(i_tx_tvalid[port] && i_tx_tdata[port] == held_data_r[port] && i_tx_tkeep[port] == held_keep_r[port]
               && i_tx_tlast[port] == held_last_r[port] && i_tx_tuser[port] == held_user_r[port]))
        $error("egress port %0d changed an offered beat", port);
    end
  end

  // Released-frame gap: from the last charge return of a frame's copies seen at admission to the
  // cycle its pages are in U, three cycles after the queue unit's count as admission asserts. A
  // lone walker raises its finish only once it has freed the pages behind it, so the gap of a
  // frame released with its head page alone runs from the later of the return and that finish.
  // A copy can return its charges after its frame is counted, which closes no gap, so each count
  // is judged LATE_WINDOW cycles later with every return of its frame seen by then.
  localparam int COUNT_TO_USE = 3;
  localparam int READERS_WAIT = NUM_PORTS + 1 + (NUM_PORTS + 3) / 2;
  localparam int GAP_BOUND = 1 + READERS_WAIT + 4 + COUNT_TO_USE;
  localparam int LATE_WINDOW = 1024;

  typedef struct {
    page_t       head;
    longint      key;
    int          counted;
    int          request;
    logic        head_only;
  } counted_frame_t;

  logic [NUM_PORTS-1:0] walk_tag;
  logic [NUM_PORTS-1:0] return_tag;
  page_t [NUM_PORTS-1:0] walk_head;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_walker
    assign walk_tag[port]   = g_egress[port].u_egress.walk_tag;
    assign return_tag[port] = g_egress[port].u_egress.return_tag;
    assign walk_head[port]  = g_egress[port].u_egress.u_walk.head_r;
  end

  // Heads of each walker's current and previous walk, by tag, with the allocation of the head page
  // that the walk belongs to. A walker can send its last beats after reclaim has freed the frame and
  // the head page is allocated again, so a return counts only for its own allocation of the page.
  page_t [NUM_PORTS-1:0][1:0]    head_by_tag_r;
  int unsigned                   generation_by_tag_r[NUM_PORTS][2];
  logic  [NUM_PORTS-1:0]         walk_tag_r;
  int unsigned                   page_generation_r[NUM_PAGES];
  logic  [1:0]                   drop_return_r;
  page_t [1:0]                   drop_head_r;
  logic                          flush_return_r;
  page_t                         flush_head_r;
  logic  [COUNT_TO_USE-1:0][1:0] count_valid_r;
  logic  [COUNT_TO_USE-1:0][1:0] count_head_only_r;
  page_t [COUNT_TO_USE-1:0][1:0] count_head_r;
  // Request cycle of each count lane, in the cycles of this check
  int                            count_request_r[COUNT_TO_USE][2];
  int                            last_return[longint];
  counted_frame_t                counted_q[$];
  int                            gap_cycle_r;
  int                            gap_worst_r;
  int unsigned                   gap_frames_r;
  int unsigned                   gap_unpaired_r;
  int unsigned                   gap_returned_later_r;
  int                            request_lag_worst_r;
  int                            head_only_worst_r;

  function automatic longint frame_key(page_t head, int unsigned generation);
    return (longint'(generation) << 20) | longint'(head);
  endfunction

  initial begin
    gap_worst_r          = 0;
    gap_frames_r         = 0;
    gap_unpaired_r       = 0;
    gap_returned_later_r = 0;
    request_lag_worst_r  = -1000;
    head_only_worst_r    = 0;
    walk_tag_r           = '0;
    for (int page = 0; page < NUM_PAGES; page++) page_generation_r[page] = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      generation_by_tag_r[port][0] = 0;
      generation_by_tag_r[port][1] = 0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      head_by_tag_r[port][walk_tag[port]] <= walk_head[port];
    end
    drop_return_r     <= {drop_return_r[0], i_drop_return};
    drop_head_r       <= {drop_head_r[0], i_drop_head};
    flush_return_r    <= i_flush_return;
    flush_head_r      <= i_flush_head;
    count_valid_r     <= {count_valid_r[COUNT_TO_USE-2:0], i_count_lane_valid};
    count_head_r      <= {count_head_r[COUNT_TO_USE-2:0], i_count_lane_head};
    count_head_only_r <= {count_head_only_r[COUNT_TO_USE-2:0], i_count_lane_head_only};
  end

  // Record every return with the cycle it reaches admission, and each count as it reaches U
  always @(posedge i_clk) begin
    page_t head;
    longint key;
    int start;
    int gap;
    counted_frame_t frame;
    if (!checking) begin
      gap_cycle_r = 0;
      last_return.delete();
      counted_q.delete();
    end else begin
      gap_cycle_r = gap_cycle_r + 1;
      for (int lane = 0; lane < 2; lane++) begin
        count_request_r[0][lane] <= gap_cycle_r - int'(stamp_t'(i_queue_cycle - i_count_lane_stamp[lane]));
      end
      for (int stage = 1; stage < COUNT_TO_USE; stage++) count_request_r[stage] <= count_request_r[stage-1];
      if (i_alloc_valid) page_generation_r[alloc_page] = page_generation_r[alloc_page] + 1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (walk_tag[port] != walk_tag_r[port])
          generation_by_tag_r[port][walk_tag[port]] = page_generation_r[walk_head[port]];
        walk_tag_r[port] = walk_tag[port];
        if (i_return_valid_at_admit[port]) begin
          head = (return_tag[port] == walk_tag[port]) ? walk_head[port] : head_by_tag_r[port][return_tag[port]];
          last_return[frame_key(head, generation_by_tag_r[port][return_tag[port]])] = gap_cycle_r;
        end
      end
      if (drop_return_r[1] != i_queue_return_valid && drop_return_r[1])
        $error("dropped copy's charges not at admission two cycles after its drop");
      if (drop_return_r[1]) last_return[frame_key(drop_head_r[1], page_generation_r[drop_head_r[1]])] = gap_cycle_r;
      if (flush_return_r && !i_queue_return_valid)
        $error("flushed copy's charges not at admission a cycle after its removal");
      if (flush_return_r) last_return[frame_key(flush_head_r, page_generation_r[flush_head_r])] = gap_cycle_r;
      // The charges that a writer end returns follow its notice, so the notice stands in for them
      if (i_writer_end_notify)
        last_return[frame_key(i_writer_end_head, page_generation_r[i_writer_end_head])] = gap_cycle_r;

      for (int lane = 0; lane < 2; lane++) begin
        if (count_valid_r[COUNT_TO_USE-1][lane]) begin
          head = count_head_r[COUNT_TO_USE-1][lane];
          counted_q.push_back('{head: head, key: frame_key(head, page_generation_r[head]), counted: gap_cycle_r,
                                request: count_request_r[COUNT_TO_USE-1][lane],
                                head_only: count_head_only_r[COUNT_TO_USE-1][lane]});
        end
      end

      // Judge each count once every return of its frame has had time to arrive
      while (counted_q.size() != 0 && counted_q[0].counted + LATE_WINDOW <= gap_cycle_r) begin
        frame = counted_q.pop_front();
        if (!last_return.exists(frame.key)) begin
          gap_unpaired_r = gap_unpaired_r + 1;
        end else if (last_return[frame.key] > frame.counted) begin
          gap_returned_later_r = gap_returned_later_r + 1;
          last_return.delete(frame.key);
        end else begin
          start = last_return[frame.key];
          last_return.delete(frame.key);
          if (frame.head_only) begin
            if (frame.counted - start > head_only_worst_r) head_only_worst_r = frame.counted - start;
            if (frame.request > start) start = frame.request;
          end else if (frame.request - start > request_lag_worst_r) begin
            // Measure how late the request that ended a whole frame came after its last charge
            // return, which the bound takes as at most zero
            request_lag_worst_r = frame.request - start;
          end
          gap = frame.counted - start;
          gap_frames_r = gap_frames_r + 1;
          if (gap > gap_worst_r) gap_worst_r = gap;
          if (gap > GAP_BOUND)
            $error("frame %0d in U %0d cycles after its last charge return, bound %0d", frame.head, gap,
                   GAP_BOUND);
        end
      end
    end
  end

  final begin
    $display("released-frame gap: worst %0d cycles over %0d frames, bound %0d; %0d frames with a charge return %s",
             gap_worst_r, gap_frames_r, GAP_BOUND, gap_returned_later_r, "after the count");
    $display("released-frame gap: %0d counts with no return seen, latest request of a whole frame %0d cycles %s %0d",
             gap_unpaired_r, request_lag_worst_r,
             "after its last charge return, worst head page released alone from the return",
             head_only_worst_r);
  end

endmodule

bind ism_top ism_tb_checker #(
  .FREE_SOURCES($bits(free_valid))
) u_checker (
  .i_clk              (i_clk),
  .i_rst_n            (i_rst_n),
  .i_alloc_valid      (alloc_valid),
  .i_alloc_bank       (alloc_bank),
  .i_alloc_index      (alloc_index),
  .i_free_valid       (free_valid),
  .i_free_ready       (free_ready),
  .i_free_page        (free_page),
  .i_free_count       (free_count),
  .i_bank_write_valid (bank_write_valid),
  .i_bank_write_page  (bank_write_page),
  .i_read_valid       (read_valid),
  .i_read_ready       (read_ready),
  .i_read_page        (read_page),
  .i_link_access_valid(link_access_valid),
  .i_link_access_kind (link_access_kind),
  .i_bank_awake       (bank_awake),
  .i_alloc_available  (alloc_available),
  .i_alloc_stall      (alloc_stall),
  .i_bank_rebuilding  (bank_rebuilding),
  .i_rx_tvalid        (i_rx_tvalid),
  .i_rx_tready        (o_rx_tready),
  .i_tx_tvalid        (o_tx_tvalid),
  .i_tx_tready        (i_tx_tready),
  .i_tx_tdata         (o_tx_tdata),
  .i_tx_tkeep         (o_tx_tkeep),
  .i_tx_tlast         (o_tx_tlast),
  .i_tx_tuser         (o_tx_tuser),
  .i_deq_valid        (i_deq_valid),
  .i_deq_ready        (o_deq_ready),
  .i_q_nonempty       (o_q_nonempty),
  .i_walk_valid       (walk_valid),
  .i_irq              (o_irq),
  .i_presetn          (i_presetn),
  .i_pready           (o_pready),
  .i_pslverr          (o_pslverr),
  .i_return_valid_at_admit(return_valid),
  .i_queue_return_valid(queue_return_valid),
  .i_drop_return      (u_queue.fire && u_queue.enqueue_drop && !u_queue.enqueue_frame.cut_through),
  .i_drop_head        (u_queue.enqueue_frame.head),
  .i_flush_return     (u_queue.flush_remove && !u_queue.flush_lookup_bound),
  .i_flush_head       (u_queue.flush_lookup_copy.head),
  .i_writer_end_notify(writer_end_notify),
  .i_writer_end_head  (u_queue.notice.head),
  .i_count_lane_valid (u_queue.u_release.count_lane_valid_r),
  .i_count_lane_head_only(u_queue.u_release.count_lane_head_only_r),
  .i_count_lane_head  (u_queue.u_release.count_lane_head_r),
  .i_count_lane_stamp (u_queue.u_release.count_lane_stamp_r),
  .i_queue_cycle      (u_queue.cycle_r)
);
