// Release count and release output

module ism_queue_release
  import ism_pkg::*;
#(
    parameter int MARK = 8
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input stamp_t i_cycle,

    // Releases from the frame state with their frames' cells, up to two a cycle, and the hold of
    // their sources
    input  logic        [1:0] i_request_valid,
    input  page_t       [1:0] i_request_head,
    input  logic        [1:0] i_request_head_only,
    input  cell_count_t [1:0] i_request_cells,
    input  stamp_t      [1:0] i_request_stamp,
    output logic              o_hold,

    // Pages of the releases of one cycle, counted as uncharged
    output logic           o_count_valid,
    output release_pages_t o_count_pages,

    // Releases to reclaim
    output logic     o_release_valid,
    output release_t o_release,
    input  logic     i_release_ready
);

  // Releases that can still arrive once the sources are held: one per walker, three
  // operations in each of the two frame-state pipelines, a writer end and an enqueue drop
  // waiting for their ports, and the two decided in the cycle the mark is reached
  localparam int SLACK = NUM_PORTS + 8 + 1;
  localparam int DEPTH = 1 << $clog2(MARK + SLACK);
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;

  // Longest wait of a walker's finish at the frame state's readers' port, with the flush's own
  // slots, and the cycles from a finish's request to the count: one into the finish register,
  // the wait, three through the readers' port and one here
  localparam int READERS_WAIT = NUM_PORTS + 1 + (NUM_PORTS + 3) / 2;
  localparam int COUNT_BOUND = 1 + READERS_WAIT + 4;

  typedef logic [COUNT_W-1:0] pointer_t;

  // One ring holds every release from its arrival until reclaim takes it. A release is offered
  // to reclaim from the cycle after its count, so its pages are counted before any is freed.
  page_t                ring_head_r          [DEPTH];
  logic                 ring_head_only_r     [DEPTH];
  cell_count_t          ring_cells_r         [DEPTH];
  pointer_t             write_r;
  pointer_t             counted_r;
  pointer_t             out_r;
  pointer_t             held;
  pointer_t             held_nxt;
  logic                 hold_r;
  logic                 push_first;
  logic                 push_second;
  page_t                push_first_head;
  logic                 push_first_head_only;
  cell_count_t          push_first_cells;
  logic           [1:0] push_count;
  logic                 output_pop;

  // Count register
  release_pages_t [1:0] lane_pages;
  logic                 count_valid_r;
  release_pages_t       count_pages_r;

  // Pack the arriving releases into the ring, the readers' port's first
  assign push_first = i_request_valid[0] || i_request_valid[1];
  assign push_second = i_request_valid[0] && i_request_valid[1];
  assign push_first_head = i_request_valid[0] ? i_request_head[0] : i_request_head[1];
  assign push_first_head_only = i_request_valid[0] ? i_request_head_only[0] : i_request_head_only[1];
  assign push_first_cells = i_request_valid[0] ? i_request_cells[0] : i_request_cells[1];
  assign push_count = 2'(push_first) + 2'(push_second);

  assign held = write_r - out_r;
  assign output_pop = o_release_valid && i_release_ready;

  // Hold the sources that can add releases while the releases held here reach the mark, from a
  // register that compares the count the next cycle holds
  assign held_nxt = held + pointer_t'(push_count) - pointer_t'(output_pop);
  assign o_hold = hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r   <= '0;
      counted_r <= '0;
      out_r     <= '0;
      hold_r    <= 1'b0;
    end else begin
      write_r   <= write_r + pointer_t'(push_count);
      counted_r <= write_r;
      out_r     <= out_r + pointer_t'(output_pop);
      hold_r    <= (held_nxt >= pointer_t'(MARK));
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_first) begin
      ring_head_r[write_r[PTR_W-1:0]]      <= push_first_head;
      ring_head_only_r[write_r[PTR_W-1:0]] <= push_first_head_only;
      ring_cells_r[write_r[PTR_W-1:0]]     <= push_first_cells;
    end
    if (push_second) begin
      ring_head_r[PTR_W'(write_r+pointer_t'(1))]      <= i_request_head[1];
      ring_head_only_r[PTR_W'(write_r+pointer_t'(1))] <= i_request_head_only[1];
      ring_cells_r[PTR_W'(write_r+pointer_t'(1))]     <= i_request_cells[1];
    end
  end

  // Count the pages of both ports' releases in the cycle after their decision, only the head of
  // a frame that a lone walker freed behind it
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_pages[lane] = '0;
      if (i_request_valid[lane]) begin
        lane_pages[lane] = i_request_head_only[lane] ? release_pages_t'(1) :
            release_pages_t'(i_request_cells[lane]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_valid_r <= 1'b0;
      count_pages_r <= '0;
    end else begin
      count_valid_r <= push_first;
      count_pages_r <= lane_pages[0] + lane_pages[1];
    end
  end

  assign o_count_valid = count_valid_r;
  assign o_count_pages = count_pages_r;

  assign o_release_valid = (counted_r != out_r);
  assign o_release = '{
          head: ring_head_r[out_r[PTR_W-1:0]],
          cells: ring_cells_r[out_r[PTR_W-1:0]],
          head_only: ring_head_only_r[out_r[PTR_W-1:0]]
      };

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_ring_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    held + pointer_t'(push_count) <= pointer_t'(DEPTH))
  else $error("%m: release unit overflow, %0d held and %0d arriving", held, push_count);

  a_hold_at_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_hold == (held >= pointer_t'(MARK)))
  else $error("%m: source hold out of step with the releases held, %0d", held);

  a_release_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_release_valid && !i_release_ready |=> o_release_valid && $stable(
      o_release
  ))
  else $error("%m: release changed before it was taken");

  a_release_has_pages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    ((i_request_valid[0] && (i_request_cells[0] == '0)) ||
     (i_request_valid[1] && (i_request_cells[1] == '0))) == 1'b0)
  else $error("%m: release of a frame with no page");

  // Carry each release's head, pages and stamp to its count, where the testbench reads them
  logic           [1:0] count_lane_valid_r;
  logic           [1:0] count_lane_head_only_r;
  page_t          [1:0] count_lane_head_r;
  release_pages_t [1:0] count_lane_pages_r;
  stamp_t         [1:0] count_lane_stamp_r;
  stamp_t         [1:0] count_wait;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_lane_valid_r <= '0;
    end else begin
      count_lane_valid_r <= i_request_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    count_lane_head_r      <= i_request_head;
    count_lane_head_only_r <= i_request_head_only;
    count_lane_pages_r     <= lane_pages;
    count_lane_stamp_r     <= i_request_stamp;
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assign count_wait[lane] = i_cycle - count_lane_stamp_r[lane];

    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      count_lane_valid_r[lane] |-> count_wait[lane] <= stamp_t'(COUNT_BOUND))
    else
      $error(
          "%m: release of frame %0d counted %0d cycles after its request, bound %0d",
          count_lane_head_r[lane],
          count_wait[lane],
          COUNT_BOUND
      );

    a_head_only_one_page :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      count_lane_valid_r[lane] && count_lane_head_only_r[lane] |->
          count_lane_pages_r[lane] == release_pages_t'(1))
    else $error("%m: head page of frame %0d counted as more pages", count_lane_head_r[lane]);
  end

  a_count_of_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_count_valid == (count_lane_valid_r != '0))
  else $error("%m: count out of step with its releases");

  a_count_sums_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_count_valid |-> o_count_pages ==
        count_lane_pages_r[0] + count_lane_pages_r[1])
  else $error("%m: count of %0d pages is not the sum of its releases", o_count_pages);
`endif

endmodule
