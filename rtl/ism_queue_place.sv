// Enqueue lookup and placement of one copy

module ism_queue_place
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Copy offered by the enqueue FIFO
    input  logic                       i_copy_valid,
    input  frame_t                     i_copy_frame,
    input  port_t                      i_copy_port,
    input  logic                       i_copy_first,
    input  logic                       i_copy_last,
    input  refcount_t                  i_copy_count,
    input  logic      [NUM_QUEUES-1:0] i_copy_queues,
    output logic                       o_copy_take,

    // Queue and record state as this cycle leaves it
    input logic  [NUM_QUEUES-1:0] i_linked_next,
    input logic  [NUM_QUEUES-1:0] i_single_next,
    input page_t [NUM_QUEUES-1:0] i_tail,
    input logic  [ NUM_PORTS-1:0] i_port_busy_next,

    // Queues that take no copy this cycle, registered
    input logic [NUM_QUEUES-1:0] i_queue_hold,

    // Pool
    input logic  i_alloc_valid,
    input page_t i_alloc_entry,
    input logic  i_pool_empty,

    // Slots of this cycle
    input logic  i_link_free,
    input logic  i_store_free,
    input logic  i_state_ready,
    input logic  i_end_desc_valid,
    input bank_t i_end_desc_macro,

    // Copy in the fire stage
    output logic                       o_fire,
    output logic                       o_place,
    output logic                       o_drop,
    output logic                       o_shared,
    output frame_t                     o_frame,
    output port_t                      o_port,
    output logic                       o_first,
    output logic                       o_last,
    output refcount_t                  o_refcount,
    output logic      [NUM_QUEUES-1:0] o_queues,
    output logic                       o_linked,
    output page_t                      o_tail,
    output copy_t                      o_copy,
    output logic      [NUM_QUEUES-1:0] o_blocked,
    output logic      [NUM_QUEUES-1:0] o_heading
);

  localparam int MACRO_W = BANK_W;
  localparam int DROP_COUNT_W = 32;

  // Fire stage
  logic                           valid_r;
  frame_t                         frame_r;
  port_t                          port_r;
  logic                           first_r;
  logic                           last_r;
  refcount_t                      count_r;
  logic        [  NUM_QUEUES-1:0] queues_r;
  logic                           linked_r;
  logic                           single_r;
  page_t                          tail_r;
  logic        [   NUM_PORTS-1:0] port_busy_r;
  logic        [DROP_COUNT_W-1:0] drop_count_r;

  // Lookups
  logic                           advance;
  logic                           copy_linked;
  logic                           copy_single;
  page_t                          copy_tail;
  logic                           held_linked;
  logic                           held_single;
  logic                           busy;
  cell_count_t                    copy_ingress_cells;

  // Decision
  logic                           shared;
  logic                           drop;
  logic                           state_needed;
  logic                           state_ok;
  logic                           desc_ok;
  logic                           record_ok;
  logic                           memory_ok;
  logic                           hold_ok;
  logic                           fire;
  logic                           place;

  assign advance     = !valid_r || fire;
  assign o_copy_take = i_copy_valid && advance;

  // Look up the offered copy as this cycle leaves its queue and record
  assign copy_linked = ((i_linked_next & i_copy_queues) != '0);
  assign copy_single = ((i_single_next & i_copy_queues) != '0);

  // Register the record flags of every port and select the source port's flag behind them, so
  // that the fire reaches the register through the records alone and not through the select
  always_comb begin
    busy = 1'b0;
    copy_ingress_cells = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (frame_r.src_port == PORT_W'(port)) begin
        busy = port_busy_r[port];
      end
      if (port_r == PORT_W'(port)) begin
        copy_ingress_cells = frame_r.ingress_cells[port];
      end
    end
  end

  // Forward the tail that a copy placed now on the same queue leaves behind
  always_comb begin
    copy_tail = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      copy_tail |= i_copy_queues[queue] ? i_tail[queue] : '0;
    end
    if (place && ((queues_r & i_copy_queues) != '0)) begin
      copy_tail = i_alloc_entry;
    end
  end

  // Refresh a held copy, whose queue may be granted while it waits
  assign held_linked = ((i_linked_next & queues_r) != '0);
  assign held_single = ((i_single_next & queues_r) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= 1'b0;
      drop_count_r <= '0;
    end else begin
      if (advance) begin
        valid_r <= i_copy_valid;
      end
      if (fire && drop && (drop_count_r != '1)) begin
        drop_count_r <= drop_count_r + DROP_COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    port_busy_r <= i_port_busy_next;
    if (advance) begin
      frame_r  <= i_copy_frame;
      port_r   <= i_copy_port;
      first_r  <= i_copy_first;
      last_r   <= i_copy_last;
      count_r  <= i_copy_count;
      queues_r <= i_copy_queues;
      linked_r <= copy_linked;
      single_r <= copy_single;
      tail_r   <= copy_tail;
    end else begin
      linked_r <= held_linked;
      single_r <= held_single;
    end
  end

  // Fire when every slot the copy needs is free
  assign shared = (count_r > refcount_t'(1)) || frame_r.cut_through;
  assign drop = !i_alloc_valid && i_pool_empty;
  assign state_needed = (first_r && shared) || drop;

  assign state_ok = !state_needed || i_state_ready;
  assign desc_ok = !first_r || !i_end_desc_valid || (i_end_desc_macro != frame_r.head[MACRO_W-1:0]);
  assign record_ok = !first_r || !frame_r.cut_through || !busy;
  assign memory_ok = drop || (i_alloc_valid && (!linked_r || (i_link_free && i_store_free)));
  assign hold_ok = ((queues_r & i_queue_hold) == '0);
  assign fire = valid_r && state_ok && desc_ok && record_ok && memory_ok && hold_ok;
  assign place = fire && !drop;

  assign o_fire = fire;
  assign o_place = place;
  assign o_drop = drop;
  assign o_shared = shared;
  assign o_frame = frame_r;
  assign o_port = port_r;
  assign o_first = first_r;
  assign o_last = last_r;
  assign o_refcount = count_r;
  assign o_queues = queues_r;
  assign o_linked = linked_r;
  assign o_tail = tail_r;
  assign o_copy = '{
          charged_cells: '0,
          head: frame_r.head,
          length: frame_r.length,
          stream: frame_r.stream,
          src_port: frame_r.src_port,
          cut_through: frame_r.cut_through,
          shared: shared,
          aborted: 1'b0,
          cut: 1'b0,
          ingress_cells: copy_ingress_cells
      };

  // Hold grants off a lone head while a copy is linked behind it
  assign o_blocked = (valid_r && single_r) ? queues_r : '0;

  // Flag an empty queue that this copy will head, whether or not it fires now
  assign o_heading = (valid_r && !linked_r) ? queues_r : '0;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_take_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_copy_take |-> i_copy_valid)
  else $error("%m: copy taken while none is offered");

  a_fire_one_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    valid_r |-> queues_r == (NUM_QUEUES'(1) << queue_of(
      port_r, frame_r.class_id
  )))
  else $error("%m: copy queue select off the copy's port and class");

  a_held_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    valid_r && !fire |=> valid_r && $stable(
      frame_r
  ) && $stable(
      queues_r
  ) && $stable(
      tail_r
  ))
  else $error("%m: held copy changed before it fired");
`endif

endmodule
