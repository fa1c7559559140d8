// Frame descriptors and release output

module ism_queue_release
  import ism_pkg::*;
#(
    parameter int MARK = 8
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input stamp_t i_cycle,

    // Descriptor writes; the writer-end write wins its macro
    input logic        i_end_write_valid,
    input page_t       i_end_write_page,
    input descriptor_t i_end_write_desc,
    input logic        i_frame_write_valid,
    input page_t       i_frame_write_page,
    input descriptor_t i_frame_write_desc,

    // Releases from the frame state, up to two a cycle, and the hold of their sources
    input  logic   [1:0] i_request_valid,
    input  page_t  [1:0] i_request_head,
    input  logic   [1:0] i_request_head_only,
    input  stamp_t [1:0] i_request_stamp,
    output logic         o_hold,

    // Pages of a release, counted as uncharged once its length is read
    output logic        o_count_valid,
    output cell_count_t o_count_pages,

    // Releases to reclaim
    output logic     o_release_valid,
    output release_t o_release,
    input  logic     i_release_ready
);

  localparam int MACRO_W = BANK_W;
  localparam int NUM_MACROS = NUM_BANKS;
  localparam int ROW_W = PAGE_W - MACRO_W;
  localparam int DESC_W = $bits(descriptor_t);

  // Releases that can still arrive once the sources are held: one per walker, three
  // operations in each of the two frame-state pipelines, a writer end and an enqueue drop
  // waiting for their ports, and the two decided in the cycle the mark is reached
  localparam int SLACK = NUM_PORTS + 8 + 1;
  localparam int DEPTH = 1 << $clog2(MARK + SLACK);
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;

  // Cycles from an operation's request to the count, so that with the three cycles that
  // admission takes to add the count to U a released frame is counted within 16 cycles
  localparam int COUNT_BOUND = 13;

  typedef logic [MACRO_W-1:0] macro_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [COUNT_W-1:0] pointer_t;

  // One ring holds every release from its arrival until reclaim takes it. A release is read
  // and counted in arrival order, then waits for reclaim at the output pointer.
  page_t                                     ring_head_r     [DEPTH];
  logic                                      ring_head_only_r[DEPTH];
  cell_count_t                               ring_cells_r    [DEPTH];
  pointer_t                                  write_r;
  pointer_t                                  read_r;
  pointer_t                                  counted_r;
  pointer_t                                  out_r;
  pointer_t                                  held;
  pointer_t                                  held_nxt;
  logic                                      hold_r;
  pointer_t                                  unread;
  logic                                      push_first;
  logic                                      push_second;
  page_t                                     push_first_head;
  logic                                      push_first_head_only;
  page_t                                     push_second_head;
  logic                                      push_second_head_only;
  logic        [          1:0]               push_count;

  // Descriptor read pipeline
  page_t                                     read_head;
  logic                                      read_head_only;
  logic                                      read_want;
  logic                                      read_busy;
  logic                                      read_take;
  logic                                      s1_valid_r;
  logic                                      s1_head_only_r;
  macro_t                                    s1_macro_r;
  logic        [    PTR_W-1:0]               s1_index_r;
  logic                                      s2_valid_r;
  logic                                      s2_head_only_r;
  logic        [    PTR_W-1:0]               s2_index_r;
  length_t                                   s2_length_r;
  logic                                      output_pop;

  // Memory
  logic        [ NUM_MACROS-1:0]             desc_enable;
  logic        [ NUM_MACROS-1:0]             desc_write;
  row_t        [ NUM_MACROS-1:0]             desc_row;
  descriptor_t [ NUM_MACROS-1:0]             desc_wdata;
  logic        [ NUM_MACROS-1:0][DESC_W-1:0] desc_rdata;
  // Only the length is read back at release
  /* verilator lint_off UNUSEDSIGNAL */
  descriptor_t                               read_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pack the arriving releases into the ring, the readers' port's first
  assign push_first            = i_request_valid[0] || i_request_valid[1];
  assign push_second           = i_request_valid[0] && i_request_valid[1];
  assign push_first_head       = i_request_valid[0] ? i_request_head[0] : i_request_head[1];
  assign push_first_head_only  = i_request_valid[0] ? i_request_head_only[0] : i_request_head_only[1];
  assign push_second_head      = i_request_head[1];
  assign push_second_head_only = i_request_head_only[1];
  assign push_count            = 2'(push_first) + 2'(push_second);

  assign held   = write_r - out_r;
  assign unread = write_r - read_r;

  // Hold the sources that can add releases while the releases held here reach the mark, from a
  // register that compares the count the next cycle holds
  assign held_nxt = held + pointer_t'(push_count) - pointer_t'(output_pop);
  assign o_hold   = hold_r;

  // Read the oldest unread release, or one as it arrives when none waits before it
  assign read_want      = (unread != '0) || push_first;
  assign read_head      = (unread != '0) ? ring_head_r[read_r[PTR_W-1:0]] : push_first_head;
  assign read_head_only = (unread != '0) ? ring_head_only_r[read_r[PTR_W-1:0]] : push_first_head_only;
  assign read_busy =
      (i_end_write_valid && (i_end_write_page[MACRO_W-1:0] == read_head[MACRO_W-1:0])) ||
      (i_frame_write_valid && (i_frame_write_page[MACRO_W-1:0] == read_head[MACRO_W-1:0]));
  assign read_take = read_want && !read_busy;

  always_comb begin
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      desc_enable[macro] = 1'b0;
      desc_write[macro]  = 1'b0;
      desc_row[macro]    = read_head[PAGE_W-1:MACRO_W];
      desc_wdata[macro]  = i_frame_write_desc;
      if (i_end_write_valid && (i_end_write_page[MACRO_W-1:0] == MACRO_W'(macro))) begin
        desc_enable[macro] = 1'b1;
        desc_write[macro]  = 1'b1;
        desc_row[macro]    = i_end_write_page[PAGE_W-1:MACRO_W];
        desc_wdata[macro]  = i_end_write_desc;
      end else if (i_frame_write_valid &&
                   (i_frame_write_page[MACRO_W-1:0] == MACRO_W'(macro))) begin
        desc_enable[macro] = 1'b1;
        desc_write[macro]  = 1'b1;
        desc_row[macro]    = i_frame_write_page[PAGE_W-1:MACRO_W];
      end else if (read_take && (read_head[MACRO_W-1:0] == MACRO_W'(macro))) begin
        desc_enable[macro] = 1'b1;
      end
    end
  end

  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_macro
    ism_sram_1rw #(
        .DEPTH(PAGES_PER_BANK),
        .WIDTH(DESC_W)
    ) u_desc (
        .i_clk        (i_clk),
        .i_enable     (desc_enable[macro]),
        .i_write      (desc_write[macro]),
        .i_addr       (desc_row[macro]),
        .i_wdata      (desc_wdata[macro]),
        .o_rdata      (desc_rdata[macro]),
        .i_light_sleep(1'b0),
        .i_shutdown   (1'b0)
    );
  end

  assign read_desc  = descriptor_t'(desc_rdata[s1_macro_r]);
  assign output_pop = o_release_valid && i_release_ready;

  // Advance the pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r    <= '0;
      read_r     <= '0;
      counted_r  <= '0;
      out_r      <= '0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      hold_r     <= 1'b0;
    end else begin
      write_r    <= write_r + pointer_t'(push_count);
      read_r     <= read_r + pointer_t'(read_take);
      counted_r  <= counted_r + pointer_t'(s2_valid_r);
      out_r      <= out_r + pointer_t'(output_pop);
      s1_valid_r <= read_take;
      s2_valid_r <= s1_valid_r;
      hold_r     <= (held_nxt >= pointer_t'(MARK));
    end
  end

  // Store arrivals, then the cells of each release once its length is read
  always_ff @(posedge i_clk) begin
    if (push_first) begin
      ring_head_r[write_r[PTR_W-1:0]]      <= push_first_head;
      ring_head_only_r[write_r[PTR_W-1:0]] <= push_first_head_only;
    end
    if (push_second) begin
      ring_head_r[PTR_W'(write_r + pointer_t'(1))]      <= push_second_head;
      ring_head_only_r[PTR_W'(write_r + pointer_t'(1))] <= push_second_head_only;
    end
    if (s2_valid_r) begin
      ring_cells_r[s2_index_r] <= cells_of(s2_length_r);
    end
  end

  always_ff @(posedge i_clk) begin
    s1_head_only_r <= read_head_only;
    s1_macro_r     <= read_head[MACRO_W-1:0];
    s1_index_r     <= read_r[PTR_W-1:0];
    s2_head_only_r <= s1_head_only_r;
    s2_index_r     <= s1_index_r;
    s2_length_r    <= read_desc.length;
  end

  // Count the pages as the length arrives
  assign o_count_valid   = s2_valid_r;
  assign o_count_pages   = s2_head_only_r ? cell_count_t'(1) : cells_of(s2_length_r);

  assign o_release_valid = (counted_r != out_r);
  assign o_release       = '{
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

  a_writes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_end_write_valid && i_frame_write_valid |->
        i_end_write_page[MACRO_W-1:0] != i_frame_write_page[MACRO_W-1:0])
  else $error("%m: two descriptor writes to one macro");

  a_hold_at_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_hold == (held >= pointer_t'(MARK)))
  else $error("%m: source hold out of step with the releases held, %0d", held);

  a_release_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_release_valid && !i_release_ready |=> o_release_valid && $stable(
      o_release
  ))
  else $error("%m: release changed before it was taken");

  page_t  s1_head_r;
  // Carry each release's head to its count, where the testbench reads it, and its stamp
  /* verilator lint_off UNUSEDSIGNAL */
  page_t  s2_head_r;
  /* verilator lint_on UNUSEDSIGNAL */
  stamp_t ring_stamp_r[DEPTH];
  stamp_t s1_stamp_r;
  stamp_t s2_stamp_r;
  stamp_t count_wait;

  always_ff @(posedge i_clk) begin
    if (push_first) begin
      ring_stamp_r[write_r[PTR_W-1:0]] <= i_request_valid[0] ? i_request_stamp[0] : i_request_stamp[1];
    end
    if (push_second) begin
      ring_stamp_r[PTR_W'(write_r + pointer_t'(1))] <= i_request_stamp[1];
    end
    if (unread != '0) begin
      s1_stamp_r <= ring_stamp_r[read_r[PTR_W-1:0]];
    end else begin
      s1_stamp_r <= i_request_valid[0] ? i_request_stamp[0] : i_request_stamp[1];
    end
    s2_stamp_r <= s1_stamp_r;
    s1_head_r  <= read_head;
    s2_head_r  <= s1_head_r;
  end

  assign count_wait = i_cycle - s2_stamp_r;

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_count_valid |-> count_wait <= stamp_t'(COUNT_BOUND))
  else $error("%m: release of frame counted %0d cycles after its request", count_wait);
`endif

endmodule
