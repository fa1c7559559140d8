// Frame descriptors and release output

module ism_queue_release
  import ism_pkg::*;
#(
    parameter int REQUEST_DEPTH = 8,
    parameter int OUTPUT_DEPTH  = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Descriptor writes; the writer-end write wins its macro
    input logic        i_end_write_valid,
    input page_t       i_end_write_page,
    input descriptor_t i_end_write_desc,
    input logic        i_frame_write_valid,
    input page_t       i_frame_write_page,
    input descriptor_t i_frame_write_desc,

    // Release requests from the frame state, and frames counted before their release
    input  logic  i_request_valid,
    input  logic  i_request_counted,
    input  logic  i_count_request_valid,
    input  page_t i_request_head,
    input  logic  i_request_head_only,
    output logic  o_request_room,
    output logic  o_count_room,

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
  localparam int REQ_PTR_W = $clog2(REQUEST_DEPTH);
  localparam int REQ_COUNT_W = $clog2(REQUEST_DEPTH + 1);
  localparam int OUT_PTR_W = $clog2(OUTPUT_DEPTH);
  localparam int OUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1);

  // Cycles from the frame state's decision to the count, checked by assertions
  localparam int COUNT_BOUND = 8;

  // Four requests may be in flight in the frame-state pipeline when room is granted. Room
  // counts every release held here, so that a request is read and counted at once and never
  // waits for reclaim.
  localparam int ROOM_MARK = REQUEST_DEPTH - 4;
  localparam int HELD_W = $clog2(OUTPUT_DEPTH + 1);

  typedef logic [MACRO_W-1:0] macro_t;
  typedef logic [ROW_W-1:0] row_t;

  typedef struct packed {
    page_t head;
    logic  head_only;
    logic  count;
    logic  forward;
  } request_t;

  // Request FIFO
  request_t                                  request_r       [REQUEST_DEPTH];
  logic        [  REQ_PTR_W-1:0]             request_rd_r;
  logic        [  REQ_PTR_W-1:0]             request_wr_r;
  logic        [REQ_COUNT_W-1:0]             request_count_r;
  request_t                                  request_in;
  request_t                                  request_head;
  logic                                      request_push;
  logic                                      request_read;
  logic                                      request_stored;
  logic                                      request_pop;

  // Descriptor read pipeline
  logic                                      read_busy;
  logic                                      s1_valid_r;
  request_t                                  s1_request_r;
  macro_t                                    s1_macro_r;
  logic                                      s2_valid_r;
  request_t                                  s2_request_r;
  length_t                                   s2_length_r;
  logic        [OUT_COUNT_W-1:0]             in_flight;
  logic        [     HELD_W-1:0]             held;
  cell_count_t                               s2_pages;

  // Output FIFO
  release_t                                  output_r        [ OUTPUT_DEPTH];
  logic        [  OUT_PTR_W-1:0]             output_rd_r;
  logic        [  OUT_PTR_W-1:0]             output_wr_r;
  logic        [OUT_COUNT_W-1:0]             output_count_r;
  logic                                      output_push;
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

  // Read a request as it arrives when none waits before it
  assign request_in = '{
          head: i_request_head,
          head_only: i_request_head_only,
          count: i_count_request_valid || !i_request_counted,
          forward: i_request_valid
      };
  assign request_head = (request_count_r == '0) ? request_in : request_r[request_rd_r];
  assign request_push = i_request_valid || i_count_request_valid;
  assign held = HELD_W'(request_count_r) + HELD_W'(in_flight) + HELD_W'(output_count_r);
  assign o_request_room = (held <= HELD_W'(OUTPUT_DEPTH - REQUEST_DEPTH)) && (request_count_r <= REQ_COUNT_W'(ROOM_MARK));
  assign o_count_room = (request_count_r <= REQ_COUNT_W'(ROOM_MARK));

  // Read when the macro is not written and the output has room
  assign in_flight = OUT_COUNT_W'(s1_valid_r && s1_request_r.forward) +
      OUT_COUNT_W'(s2_valid_r && s2_request_r.forward);
  assign read_busy =
      (i_end_write_valid && (i_end_write_page[MACRO_W-1:0] == request_head.head[MACRO_W-1:0])) ||
      (i_frame_write_valid && (i_frame_write_page[MACRO_W-1:0] == request_head.head[MACRO_W-1:0]));
  assign request_read = ((request_count_r != '0) || request_push) && !read_busy &&
      ((output_count_r + in_flight) < OUT_COUNT_W'(OUTPUT_DEPTH));
  assign request_pop = request_read && (request_count_r != '0);
  assign request_stored = request_push && !(request_read && (request_count_r == '0));

  always_comb begin
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      desc_enable[macro] = 1'b0;
      desc_write[macro]  = 1'b0;
      desc_row[macro]    = request_head.head[PAGE_W-1:MACRO_W];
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
      end else if (request_read && (request_head.head[MACRO_W-1:0] == MACRO_W'(macro))) begin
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_rd_r    <= '0;
      request_wr_r    <= '0;
      request_count_r <= '0;
      s1_valid_r      <= 1'b0;
      s2_valid_r      <= 1'b0;
      output_rd_r     <= '0;
      output_wr_r     <= '0;
      output_count_r  <= '0;
    end else begin
      if (request_stored) begin
        request_wr_r <= (request_wr_r == REQ_PTR_W'(REQUEST_DEPTH - 1)) ? '0 :
            request_wr_r + REQ_PTR_W'(1);
      end
      if (request_pop) begin
        request_rd_r <= (request_rd_r == REQ_PTR_W'(REQUEST_DEPTH - 1)) ? '0 :
            request_rd_r + REQ_PTR_W'(1);
      end
      request_count_r <= request_count_r + REQ_COUNT_W'(request_stored) - REQ_COUNT_W'(request_pop);
      s1_valid_r <= request_read;
      s2_valid_r <= s1_valid_r;
      if (output_push) begin
        output_wr_r <= (output_wr_r == OUT_PTR_W'(OUTPUT_DEPTH - 1)) ? '0 :
            output_wr_r + OUT_PTR_W'(1);
      end
      if (output_pop) begin
        output_rd_r <= (output_rd_r == OUT_PTR_W'(OUTPUT_DEPTH - 1)) ? '0 :
            output_rd_r + OUT_PTR_W'(1);
      end
      output_count_r <= output_count_r + OUT_COUNT_W'(output_push) - OUT_COUNT_W'(output_pop);
    end
  end

  // Count the pages as the length arrives, and queue the release
  assign s2_pages = s2_request_r.head_only ? cell_count_t'(1) : cells_of(s2_length_r);
  assign o_count_valid = s2_valid_r && s2_request_r.count;
  assign o_count_pages = s2_pages;
  assign output_push = s2_valid_r && s2_request_r.forward;

  // Capture the length, then count its cells
  always_ff @(posedge i_clk) begin
    if (request_stored) begin
      request_r[request_wr_r] <= request_in;
    end
    s1_request_r <= request_head;
    s1_macro_r   <= request_head.head[MACRO_W-1:0];
    s2_request_r <= s1_request_r;
    s2_length_r  <= read_desc.length;
    if (output_push) begin
      output_r[output_wr_r] <= '{
          head: s2_request_r.head,
          cells: cells_of(s2_length_r),
          head_only: s2_request_r.head_only
      };
    end
  end

  assign o_release_valid = (output_count_r != '0);
  assign o_release       = output_r[output_rd_r];

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_request_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    request_push |-> request_count_r < REQ_COUNT_W'(REQUEST_DEPTH))
  else $error("%m: release request FIFO overflow");

  a_request_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    !(i_request_valid && i_count_request_valid))
  else $error("%m: release and count request in one cycle");

  a_output_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    output_count_r <= OUT_COUNT_W'(OUTPUT_DEPTH))
  else $error("%m: release output FIFO overflow");

  a_writes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_end_write_valid && i_frame_write_valid |->
        i_end_write_page[MACRO_W-1:0] != i_frame_write_page[MACRO_W-1:0])
  else $error("%m: two descriptor writes to one macro");

  // Counting at the read keeps a released page out of the shared use for a few cycles only
  a_read_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (request_count_r != '0) && !read_busy |-> request_pop)
  else $error("%m: release request waits for the output");

  a_arrival_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    request_push && !read_busy |-> request_read)
  else $error("%m: arriving release request waits for the output");

  // Stamp each request with its arrival, a cycle after the frame state decided it
  localparam int STAMP_W = 8;

  logic [STAMP_W-1:0] cycle_r;
  logic [STAMP_W-1:0] stamp_r[REQUEST_DEPTH];
  logic [STAMP_W-1:0] s1_stamp_r;
  logic [STAMP_W-1:0] s2_stamp_r;
  logic [STAMP_W-1:0] head_wait;
  logic [STAMP_W-1:0] count_wait;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + STAMP_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (request_stored) begin
      stamp_r[request_wr_r] <= cycle_r;
    end
    s1_stamp_r <= (request_count_r == '0) ? cycle_r : stamp_r[request_rd_r];
    s2_stamp_r <= s1_stamp_r;
  end

  assign head_wait  = cycle_r - stamp_r[request_rd_r] + STAMP_W'(1);
  assign count_wait = cycle_r - s2_stamp_r + STAMP_W'(1);

  // Every request leaves the FIFO in time to be counted within the bound
  a_request_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (request_count_r != '0) |-> head_wait <= STAMP_W'(COUNT_BOUND - 2))
  else $error("%m: release request waited %0d cycles since its decision", head_wait);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_count_valid |-> count_wait <= STAMP_W'(COUNT_BOUND))
  else $error("%m: release counted %0d cycles after its decision", count_wait);

  a_release_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_release_valid && !i_release_ready |=> o_release_valid && $stable(
      o_release
  ))
  else $error("%m: release changed before it was taken");
`endif

endmodule
