// Queue enqueue FIFO and copy expansion

module ism_queue_enqueue
  import ism_pkg::*;
#(
    parameter int DEPTH = 16
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [7:0] i_backlog_mark,

    input  logic   i_frame_valid,
    input  frame_t i_frame,
    output logic   o_frame_ready,
    output logic   o_backlog,

    output logic                       o_copy_valid,
    output frame_t                     o_copy_frame,
    output port_t                      o_copy_port,
    output logic                       o_copy_first,
    output logic                       o_copy_last,
    output refcount_t                  o_copy_count,
    output logic      [NUM_QUEUES-1:0] o_copy_queue,
    input  logic                       i_copy_take
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int BACKLOG_W = $clog2(DEPTH * NUM_PORTS + 1);
  localparam int MARK_W = (BACKLOG_W > 8) ? BACKLOG_W : 8;

  // Frame FIFO
  frame_t                     fifo_frame_r   [DEPTH];
  refcount_t                  fifo_count_r   [DEPTH];
  logic      [     PTR_W-1:0] rd_ptr_r;
  logic      [     PTR_W-1:0] rd_ptr_nxt;
  logic      [     PTR_W-1:0] wr_ptr_r;
  logic      [     PTR_W-1:0] wr_ptr_nxt;
  logic      [   COUNT_W-1:0] count_r;
  logic      [   COUNT_W-1:0] count_nxt;
  logic                       push;
  logic                       pop;
  refcount_t                  push_copies;

  // Expansion of the head frame
  logic                       started_r;
  logic                       started_nxt;
  port_map_t                  remaining_r;
  port_map_t                  remaining_nxt;
  port_map_t                  current_map;
  port_map_t                  lowest_bit;
  port_map_t                  rest_map;
  port_t                      lowest_port;
  logic                       load;

  // Output copy register
  logic                       copy_valid_r;
  logic                       copy_valid_nxt;
  frame_t                     copy_frame_r;
  port_t                      copy_port_r;
  logic                       copy_first_r;
  logic                       copy_last_r;
  refcount_t                  copy_count_r;
  logic      [NUM_QUEUES-1:0] copy_queue_r;

  // Backlog count in copies
  logic      [ BACKLOG_W-1:0] backlog_r;
  logic      [ BACKLOG_W-1:0] backlog_nxt;
  logic                       backlog_flag_r;

  assign o_frame_ready = (count_r != COUNT_W'(DEPTH));
  assign push = i_frame_valid && o_frame_ready;

  // Count the copies of an arriving frame
  always_comb begin
    push_copies = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      push_copies = push_copies + REFCOUNT_W'(i_frame.port_map[port]);
    end
  end

  // Pick the lowest destination still to be copied
  always_comb begin
    current_map = started_r ? remaining_r : fifo_frame_r[rd_ptr_r].port_map;
    lowest_bit  = current_map & (~current_map + NUM_PORTS'(1));
    rest_map    = current_map & ~lowest_bit;
    lowest_port = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (current_map[port]) begin
        lowest_port = PORT_W'(port);
      end
    end
  end

  assign load = (count_r != '0) && (!copy_valid_r || i_copy_take);

  // Advance the expansion
  always_comb begin
    started_nxt    = started_r;
    remaining_nxt  = remaining_r;
    copy_valid_nxt = copy_valid_r && !i_copy_take;
    pop            = 1'b0;
    if (load) begin
      copy_valid_nxt = (current_map != '0);
      if (rest_map == '0) begin
        pop         = 1'b1;
        started_nxt = 1'b0;
      end else begin
        started_nxt   = 1'b1;
        remaining_nxt = rest_map;
      end
    end
  end

  // Update FIFO pointers and backlog
  always_comb begin
    rd_ptr_nxt  = rd_ptr_r;
    wr_ptr_nxt  = wr_ptr_r;
    count_nxt   = count_r;
    backlog_nxt = backlog_r;
    if (push) begin
      wr_ptr_nxt  = (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + PTR_W'(1);
      backlog_nxt = backlog_nxt + BACKLOG_W'(push_copies);
    end
    if (pop) begin
      rd_ptr_nxt = (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + PTR_W'(1);
    end
    if (load && (current_map != '0)) begin
      backlog_nxt = backlog_nxt - BACKLOG_W'(1);
    end
    count_nxt = count_r + COUNT_W'(push) - COUNT_W'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r       <= '0;
      wr_ptr_r       <= '0;
      count_r        <= '0;
      started_r      <= 1'b0;
      copy_valid_r   <= 1'b0;
      backlog_r      <= '0;
      backlog_flag_r <= 1'b0;
    end else begin
      rd_ptr_r       <= rd_ptr_nxt;
      wr_ptr_r       <= wr_ptr_nxt;
      count_r        <= count_nxt;
      started_r      <= started_nxt;
      copy_valid_r   <= copy_valid_nxt;
      backlog_r      <= backlog_nxt;
      backlog_flag_r <= (MARK_W'(backlog_nxt) > MARK_W'(i_backlog_mark));
    end
  end

  // Store frames and load copies
  always_ff @(posedge i_clk) begin
    remaining_r <= remaining_nxt;
    if (push) begin
      fifo_frame_r[wr_ptr_r] <= i_frame;
      fifo_count_r[wr_ptr_r] <= push_copies;
    end
    if (load) begin
      copy_frame_r <= fifo_frame_r[rd_ptr_r];
      copy_port_r  <= lowest_port;
      copy_first_r <= !started_r;
      copy_last_r  <= (rest_map == '0);
      copy_count_r <= fifo_count_r[rd_ptr_r];
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        copy_queue_r[queue] <=
            (queue_of(lowest_port, fifo_frame_r[rd_ptr_r].class_id) == QUEUE_W'(queue));
      end
    end
  end

  assign o_copy_valid = copy_valid_r;
  assign o_copy_frame = copy_frame_r;
  assign o_copy_port  = copy_port_r;
  assign o_copy_first = copy_first_r;
  assign o_copy_last  = copy_last_r;
  assign o_copy_count = copy_count_r;
  assign o_copy_queue = copy_queue_r;
  assign o_backlog    = backlog_flag_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) count_r <= COUNT_W'(DEPTH))
  else $error("%m: enqueue FIFO overflow");

  a_push_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) push |-> count_r < COUNT_W'(DEPTH))
  else $error("%m: frame pushed into a full FIFO");

  a_frame_has_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) push |-> i_frame.port_map != '0)
  else $error("%m: frame without destinations");

  a_take_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_copy_take |-> copy_valid_r)
  else $error("%m: copy taken while none is offered");

  a_copy_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    copy_valid_r && !i_copy_take |=> copy_valid_r && $stable(
      copy_frame_r
  ) && $stable(
      copy_port_r
  ))
  else $error("%m: offered copy changed before it was taken");

  a_copy_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    copy_valid_r |-> copy_queue_r == (NUM_QUEUES'(1) << queue_of(
      copy_port_r, copy_frame_r.class_id
  )))
  else $error("%m: copy queue select does not match the copy");
`endif

endmodule
