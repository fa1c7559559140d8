// Uncharged page count

module ism_admit_uncharged
  import ism_pkg::*;
#(
    // Edges from an event at the ports to the count
    localparam int ADD_LATENCY = 2,
    localparam int ADD_BOUND   = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Released frames and discarded chains
    input logic           i_release_count_valid,
    input release_pages_t i_release_count_pages,
    input logic           i_discard_valid,
    input logic           i_discard_ready,
    input cell_count_t    i_discard_pages,

    // Lone walkers
    input logic        [NUM_PORTS-1:0] i_held_valid,
    input cell_count_t [NUM_PORTS-1:0] i_held_pages,
    input logic        [NUM_PORTS-1:0] i_held_free,
    input logic        [NUM_PORTS-1:0] i_walker_left_valid,
    input cell_count_t [NUM_PORTS-1:0] i_walker_left_pages,

    // Reclaim and sweep
    input logic        i_reclaim_free_valid,
    input logic        i_reclaim_free_ready,
    input logic        i_reclaim_left_valid,
    input cell_count_t i_reclaim_left_pages,
    input logic        i_sweep_free_valid,
    input logic        i_sweep_free_ready,

    // Frames left with no paying copy by a cut, counted here until their writer end is taken
    input logic        i_cut_valid,
    input cell_count_t i_cut_pages,
    input logic        i_end_valid,
    input cell_count_t i_end_pages,

    // Checks only
    /* verilator lint_off UNUSEDSIGNAL */
    // Read by the simulation checks alone
    input logic                 i_reclaim_busy,
    input logic                 i_release_valid,
    input logic [NUM_PORTS-1:0] i_walker_idle,
    input logic                 i_alloc_stall,
    input logic [NUM_BANKS-1:0] i_bank_awake,
    input logic [          7:0] i_reclaim_share,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [PAGE_COUNT_W-1:0] o_uncharged
);

  localparam int FREE_COUNT_W = $clog2(NUM_PORTS + 2);
  localparam int DIFF_W = PAGE_COUNT_W + 3;

  typedef logic [PAGE_COUNT_W-1:0] page_count_t;
  typedef logic [FREE_COUNT_W-1:0] free_count_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  // Input registers
  release_pages_t                 release_r;
  logic                           discard_valid_r;
  logic                           discard_taken_r;
  cell_count_t                    discard_pages_r;
  logic                           discard_seen_r;
  logic           [NUM_PORTS-1:0] held_valid_r;
  cell_count_t    [NUM_PORTS-1:0] held_pages_r;
  logic           [NUM_PORTS-1:0] held_free_r;
  logic           [NUM_PORTS-1:0] walker_left_valid_r;
  cell_count_t    [NUM_PORTS-1:0] walker_left_pages_r;
  logic                           reclaim_free_r;
  cell_count_t                    reclaim_left_r;
  logic                           sweep_free_r;
  cell_count_t                    cut_r;
  cell_count_t                    end_r;
  cell_count_t    [NUM_PORTS-1:0] held_pages;
  cell_count_t    [NUM_PORTS-1:0] walker_left_pages;

  // Sum registers
  page_count_t                    release_sum_r;
  page_count_t                    discard_sum_r;
  page_count_t                    held_sum_r;
  page_count_t                    walker_left_sum_r;
  free_count_t                    free_sum_r;
  page_count_t                    reclaim_left_sum_r;
  logic                           sweep_free_sum_r;
  page_count_t                    cut_sum_r;
  page_count_t                    end_sum_r;
  page_count_t                    held_sum_nxt;
  page_count_t                    walker_left_sum_nxt;
  free_count_t                    free_sum_nxt;
  logic                           discard_new;

  // Count and owed frees
  page_count_t                    uncharged_r;
  page_count_t                    uncharged_nxt;
  page_count_t                    free_owed_r;
  page_count_t                    free_owed_nxt;
  page_count_t                    left_uncharged_r;
  page_count_t                    left_uncharged_nxt;
  logic                           sweep_left_free;
  diff_t                          balance;

  // Register every event as it arrives, so that no path from another unit reaches the count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r           <= '0;
      discard_valid_r     <= 1'b0;
      discard_taken_r     <= 1'b0;
      held_valid_r        <= '0;
      held_free_r         <= '0;
      walker_left_valid_r <= '0;
      reclaim_free_r      <= 1'b0;
      reclaim_left_r      <= '0;
      sweep_free_r        <= 1'b0;
      cut_r               <= '0;
      end_r               <= '0;
    end else begin
      release_r           <= i_release_count_valid ? i_release_count_pages : '0;
      discard_valid_r     <= i_discard_valid;
      discard_taken_r     <= i_discard_valid && i_discard_ready;
      held_valid_r        <= i_held_valid;
      walker_left_valid_r <= i_walker_left_valid;
      held_free_r         <= i_held_free;
      reclaim_free_r      <= i_reclaim_free_valid && i_reclaim_free_ready;
      reclaim_left_r      <= i_reclaim_left_valid ? i_reclaim_left_pages : '0;
      sweep_free_r        <= i_sweep_free_valid && i_sweep_free_ready;
      cut_r               <= i_cut_valid ? i_cut_pages : '0;
      end_r               <= i_end_valid ? i_end_pages : '0;
    end
  end

  // Take the walkers' page counts with no gate and no reset in front, because they arrive late
  // through the egress unit, and drop those without their valid behind the registers
  always_ff @(posedge i_clk) begin
    discard_pages_r     <= i_discard_pages;
    held_pages_r        <= i_held_pages;
    walker_left_pages_r <= i_walker_left_pages;
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      held_pages[port]        = held_valid_r[port] ? held_pages_r[port] : '0;
      walker_left_pages[port] = walker_left_valid_r[port] ? walker_left_pages_r[port] : '0;
    end
  end

  // Count a discarded chain once, in the first cycle the write pipeline offers it
  assign discard_new = discard_valid_r && !discard_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_seen_r <= 1'b0;
    end else begin
      discard_seen_r <= discard_valid_r && !discard_taken_r;
    end
  end

  // Add up the pages and frees of every port in the cycle they arrive
  always_comb begin
    held_sum_nxt        = '0;
    walker_left_sum_nxt = '0;
    free_sum_nxt        = free_count_t'(reclaim_free_r);
    for (int port = 0; port < NUM_PORTS; port++) begin
      held_sum_nxt        = held_sum_nxt + page_count_t'(held_pages[port]);
      walker_left_sum_nxt = walker_left_sum_nxt + page_count_t'(walker_left_pages[port]);
      free_sum_nxt        = free_sum_nxt + free_count_t'(held_free_r[port]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_sum_r      <= '0;
      discard_sum_r      <= '0;
      held_sum_r         <= '0;
      walker_left_sum_r  <= '0;
      free_sum_r         <= '0;
      reclaim_left_sum_r <= '0;
      sweep_free_sum_r   <= 1'b0;
      cut_sum_r          <= '0;
      end_sum_r          <= '0;
    end else begin
      release_sum_r      <= page_count_t'(release_r);
      discard_sum_r      <= discard_new ? page_count_t'(discard_pages_r) : '0;
      held_sum_r         <= held_sum_nxt;
      walker_left_sum_r  <= walker_left_sum_nxt;
      free_sum_r         <= free_sum_nxt;
      reclaim_left_sum_r <= page_count_t'(reclaim_left_r);
      sweep_free_sum_r   <= sweep_free_r;
      cut_sum_r          <= page_count_t'(cut_r);
      end_sum_r          <= page_count_t'(end_r);
    end
  end

  // Take sweep frees out only while pages left behind a broken chain are counted, because the
  // sweep can free such a page before it is added
  assign sweep_left_free = sweep_free_sum_r && (left_uncharged_r != '0);

  // Apply every add and free at once. Frees beyond the count are owed until the pages they
  // belong to are added, so the count never drops below the pages in it.
  assign balance = diff_t'(uncharged_r) + diff_t'(release_sum_r) + diff_t'(discard_sum_r) +
      diff_t'(held_sum_r) + diff_t'(walker_left_sum_r) + diff_t'(cut_sum_r) - diff_t'(end_sum_r) -
      diff_t'(free_owed_r) - diff_t'(free_sum_r) - diff_t'(sweep_left_free);

  always_comb begin
    if (balance < 0) begin
      uncharged_nxt = '0;
      free_owed_nxt = page_count_t'(-balance);
    end else begin
      uncharged_nxt = page_count_t'(balance);
      free_owed_nxt = '0;
    end
  end

  // Keep pages left behind an uncorrectable link until the sweep frees them
  assign left_uncharged_nxt = left_uncharged_r + reclaim_left_sum_r + walker_left_sum_r -
      page_count_t'(sweep_left_free);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      uncharged_r      <= '0;
      free_owed_r      <= '0;
      left_uncharged_r <= '0;
    end else begin
      uncharged_r      <= uncharged_nxt;
      free_owed_r      <= free_owed_nxt;
      left_uncharged_r <= left_uncharged_nxt;
    end
  end

  assign o_uncharged = uncharged_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  initial begin
    assert (ADD_LATENCY <= ADD_BOUND)
    else $error("%m: uncharged pages counted %0d edges after their event", ADD_LATENCY);
  end

  // Sum every source at the ports and as it is applied. Each applied total must equal the total
  // at the ports ADD_LATENCY edges earlier, so every page is counted exactly once and in time.
  localparam int TOTAL_W = 40;

  typedef logic [TOTAL_W-1:0] total_t;

  logic   port_discard_seen_r;
  logic   port_discard_new;
  total_t port_release_r;
  total_t port_discard_r;
  total_t port_held_r;
  total_t port_walker_left_r;
  total_t port_reclaim_left_r;
  total_t port_cut_r;
  total_t port_end_r;
  total_t applied_cut_r;
  total_t applied_end_r;
  total_t applied_release_r;
  total_t applied_discard_r;
  total_t applied_held_r;
  total_t applied_walker_left_r;
  total_t applied_reclaim_left_r;
  total_t port_held_nxt;
  total_t port_walker_left_nxt;

  assign port_discard_new = i_discard_valid && !port_discard_seen_r;

  always_comb begin
    port_held_nxt        = port_held_r;
    port_walker_left_nxt = port_walker_left_r;
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_held_nxt = port_held_nxt + (i_held_valid[port] ? total_t'(i_held_pages[port]) : '0);
      port_walker_left_nxt = port_walker_left_nxt +
          (i_walker_left_valid[port] ? total_t'(i_walker_left_pages[port]) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_discard_seen_r    <= 1'b0;
      port_release_r         <= '0;
      port_discard_r         <= '0;
      port_held_r            <= '0;
      port_walker_left_r     <= '0;
      port_reclaim_left_r    <= '0;
      port_cut_r             <= '0;
      port_end_r             <= '0;
      applied_cut_r          <= '0;
      applied_end_r          <= '0;
      applied_release_r      <= '0;
      applied_discard_r      <= '0;
      applied_held_r         <= '0;
      applied_walker_left_r  <= '0;
      applied_reclaim_left_r <= '0;
    end else begin
      port_discard_seen_r <= i_discard_valid && !i_discard_ready;
      port_release_r <= port_release_r +
          (i_release_count_valid ? total_t'(i_release_count_pages) : '0);
      port_discard_r <= port_discard_r + (port_discard_new ? total_t'(i_discard_pages) : '0);
      port_held_r <= port_held_nxt;
      port_walker_left_r <= port_walker_left_nxt;
      port_reclaim_left_r <= port_reclaim_left_r +
          (i_reclaim_left_valid ? total_t'(i_reclaim_left_pages) : '0);
      port_cut_r <= port_cut_r + (i_cut_valid ? total_t'(i_cut_pages) : '0);
      port_end_r <= port_end_r + (i_end_valid ? total_t'(i_end_pages) : '0);
      applied_cut_r <= applied_cut_r + total_t'(cut_sum_r);
      applied_end_r <= applied_end_r + total_t'(end_sum_r);
      applied_release_r <= applied_release_r + total_t'(release_sum_r);
      applied_discard_r <= applied_discard_r + total_t'(discard_sum_r);
      applied_held_r <= applied_held_r + total_t'(held_sum_r);
      applied_walker_left_r <= applied_walker_left_r + total_t'(walker_left_sum_r);
      applied_reclaim_left_r <= applied_reclaim_left_r + total_t'(reclaim_left_sum_r);
    end
  end

  // Count the edges since reset up to the longest look-back below. The checks that look back wait
  // for it, because a reset clears the totals they compare with values from before it.
  localparam int COUNT_TO_USE = 3;
  localparam int LOOK_BACK = (COUNT_TO_USE > ADD_LATENCY) ? COUNT_TO_USE : ADD_LATENCY;

  logic look_back_on;

  ism_look_back #(
      .DEPTH(LOOK_BACK)
  ) u_look_back (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (look_back_on)
  );

  a_release_added :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
      applied_release_r == $past(
      port_release_r, ADD_LATENCY
  ))
  else $error("%m: released pages not counted %0d edges after their release count", ADD_LATENCY);

  // Check that a release count is in the uncharged pages, and so in U, from the third cycle
  // after the cycle it is offered, the fixed part of the released-frame bound
  total_t port_release_now;

  assign port_release_now = port_release_r +
      (i_release_count_valid ? total_t'(i_release_count_pages) : '0);

  a_release_count_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
    applied_release_r == $past(
      port_release_now, COUNT_TO_USE
  ))
  else $error("%m: released pages not in U %0d cycles after their count", COUNT_TO_USE);

  a_discard_added :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
      applied_discard_r == $past(
      port_discard_r, ADD_LATENCY
  ))
  else $error("%m: discarded pages not counted %0d edges after their chain", ADD_LATENCY);

  a_held_added :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
      applied_held_r == $past(
      port_held_r, ADD_LATENCY
  ))
  else $error("%m: held pages not counted %0d edges after their walker", ADD_LATENCY);

  a_walker_left_added :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
      applied_walker_left_r == $past(
      port_walker_left_r, ADD_LATENCY
  ))
  else $error("%m: pages left by a walker not counted %0d edges later", ADD_LATENCY);

  a_reclaim_left_added :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
      applied_reclaim_left_r == $past(
      port_reclaim_left_r, ADD_LATENCY
  ))
  else $error("%m: pages left by reclaim not kept %0d edges later", ADD_LATENCY);

  // Pages of a frame left with no paying copy are counted within the same edges as a release,
  // and taken out again only as many as were counted
  a_cut_added :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
      (applied_cut_r == $past(
      port_cut_r, ADD_LATENCY
  )) && (applied_end_r == $past(
      port_end_r, ADD_LATENCY
  )))
  else $error("%m: pages of a cut frame not counted %0d edges after their cut", ADD_LATENCY);

  a_cut_taken_out_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) port_end_r <= port_cut_r)
  else $error("%m: more pages of cut frames taken out than counted");

  // Frees are owed only while the count is empty
  a_uncharged_owed_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (free_owed_r == '0) || (uncharged_r == '0))
  else $error("%m: %0d frees owed with %0d pages counted", free_owed_r, uncharged_r);

  a_uncharged_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      uncharged_r <= page_count_t'(NUM_PAGES))
  else $error("%m: more uncharged pages than the buffer holds");

  // Track held pages that lone walkers have yet to free
  logic [PAGE_COUNT_W-1:0] held_unfreed_r;
  logic [PAGE_COUNT_W-1:0] held_free_count;

  always_comb begin
    held_free_count = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      held_free_count = held_free_count + PAGE_COUNT_W'(i_held_free[port]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_unfreed_r <= '0;
    end else begin
      held_unfreed_r <= held_unfreed_r + PAGE_COUNT_W'(port_held_nxt - port_held_r) - held_free_count;
    end
  end

  // Nothing waits in the input and sum registers
  logic pipeline_empty;

  assign pipeline_empty = (release_r == '0) && !discard_valid_r && (held_pages == '0) &&
      (held_free_r == '0) && (walker_left_pages == '0) && !reclaim_free_r && (reclaim_left_r == '0) &&
      !sweep_free_r && (cut_r == '0) && (end_r == '0) && (cut_sum_r == '0) && (end_sum_r == '0) &&
      (release_sum_r == '0) && (discard_sum_r == '0) && (held_sum_r == '0) &&
      (walker_left_sum_r == '0) && (free_sum_r == '0) && (reclaim_left_sum_r == '0) &&
      !sweep_free_sum_r;

  // Pages that reclaim leaves to the sweep stay counted until the sweep frees them. A held page
  // stays counted while its walker waits for the free port, which can take several cycles when
  // every walker frees at once.
  a_uncharged_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || i_reclaim_left_valid)
      !i_reclaim_busy && !i_release_valid && !i_discard_valid && pipeline_empty &&
      (left_uncharged_r == '0) && (free_owed_r == '0) && (held_unfreed_r == '0) && (port_cut_r == port_end_r)
      |-> uncharged_r == '0)
  else $error("%m: %0d uncharged pages left with reclaim idle", uncharged_r);

  a_held_freed_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (i_walker_idle == '1) |-> held_unfreed_r == '0)
  else $error("%m: %0d held pages not freed with every walker idle", held_unfreed_r);

  // A cell that waits for a free page while reclaim has uncharged pages to free gets one within
  // the wait bound. Waits for a bank to wake and for the sweep are left out.
  logic [15:0] page_wait_r;
  logic        page_wait_counted;

  assign page_wait_counted = i_alloc_stall && (i_bank_awake == '1) &&
      (uncharged_r > left_uncharged_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !page_wait_counted) begin
      page_wait_r <= '0;
    end else if (page_wait_r != '1) begin
      page_wait_r <= page_wait_r + 16'd1;
    end
  end

  a_page_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      page_wait_r <= (16'(i_reclaim_share) << 2) + 16'd64)
  else
    $error(
        "%m: a cell waited %0d cycles for a page while reclaim had uncharged pages", page_wait_r
    );
`endif

endmodule
