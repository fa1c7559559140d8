// Dequeue grants

module ism_queue_grant
  import ism_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_enable,
    input logic                   i_stall,
    input logic [NUM_CLASSES-1:0] i_class_scheduled,

    // Scheduler
    input  logic [NUM_PORTS-1:0]              i_deq_valid,
    input  logic [NUM_PORTS-1:0][CLASS_W-1:0] i_deq_class,
    output logic [NUM_PORTS-1:0]              o_deq_ready,

    // Queue heads
    input logic  [NUM_QUEUES-1:0] i_head_ready,
    input logic  [NUM_QUEUES-1:0] i_head_arriving,
    input logic  [NUM_QUEUES-1:0] i_head_blocked,
    input logic  [NUM_QUEUES-1:0] i_head_flushing,
    input copy_t [NUM_QUEUES-1:0] i_head_copy,
    input logic  [NUM_QUEUES-1:0] i_head_bound,
    input logic  [NUM_QUEUES-1:0] i_head_fetch,
    input page_t [NUM_QUEUES-1:0] i_head_entry,

    // Writer end notice
    input logic        i_notify,
    // The notice is matched to a head by its source port, so its head is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input writer_end_t i_notice,
    /* verilator lint_on UNUSEDSIGNAL */

    // Walkers
    input  logic  [NUM_PORTS-1:0] i_walker_idle,
    output logic  [NUM_PORTS-1:0] o_walk_valid,
    output walk_t [NUM_PORTS-1:0] o_walk,

    // Grant taken this cycle
    output logic                    o_grant_valid,
    output logic   [NUM_QUEUES-1:0] o_grant_queues,
    output queue_t                  o_grant_queue,
    output port_t                   o_grant_port,
    output page_t                   o_grant_head,
    output logic                    o_grant_shared,
    output logic                    o_grant_fetch,
    output page_t                   o_grant_entry
);

  localparam int CELL_SHIFT = $clog2(CELL_BYTES);

  typedef logic [NUM_CLASSES-1:0] class_map_t;

  // Requests and choice, registered
  logic       [ NUM_PORTS-1:0] request_valid_r;
  class_map_t [ NUM_PORTS-1:0] request_classes_r;
  logic       [ NUM_PORTS-1:0] after_r;
  logic       [ NUM_PORTS-1:0] offer_r;
  port_t                       offer_port_r;
  class_t                      offer_class;
  logic       [ NUM_PORTS-1:0] eligible;
  logic                        choice_any;
  port_t                       choice_port;

  // Per-port view of its own queues
  class_map_t [ NUM_PORTS-1:0] class_ready;
  class_map_t [ NUM_PORTS-1:0] class_soon;
  logic       [ NUM_PORTS-1:0] port_ready;
  copy_t      [ NUM_PORTS-1:0] port_copy;
  copy_t      [NUM_QUEUES-1:0] final_copy;
  logic       [NUM_QUEUES-1:0] final_bound;
  logic       [ NUM_PORTS-1:0] port_fetch;
  page_t      [ NUM_PORTS-1:0] port_entry;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
        queue_t queue;
        queue = queue_of(PORT_W'(port), CLASS_W'(class_id));
        class_ready[port][class_id] = i_head_ready[queue] && !i_head_blocked[queue] &&
            !i_head_flushing[queue];
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
        queue_t queue;
        queue = queue_of(PORT_W'(port), CLASS_W'(class_id));
        class_soon[port][class_id] = (i_head_ready[queue] || i_head_arriving[queue]) &&
            !i_head_flushing[queue];
      end
    end
  end

  // Choose next cycle's port from the registered requests. A head that arrives
  // this cycle counts as ready, so a held request is granted in the first
  // cycle that its queue shows a frame.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      eligible[port] = request_valid_r[port] && ((class_soon[port] & request_classes_r[port]) != '0) &&
          i_walker_idle[port] && !offer_r[port];
    end
  end

  // Take the lowest eligible port after the last chosen one, else the lowest of all
  always_comb begin
    logic [NUM_PORTS-1:0] masked;
    logic [NUM_PORTS-1:0] candidates;
    masked      = eligible & after_r;
    candidates  = (masked != '0) ? masked : eligible;
    choice_port = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (candidates[port]) begin
        choice_port = PORT_W'(port);
      end
    end
    choice_any = (eligible != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= '0;
      offer_r         <= '0;
      offer_port_r    <= '0;
      after_r         <= '1;
    end else begin
      request_valid_r <= i_deq_valid;
      offer_r         <= '0;
      if (choice_any) begin
        offer_r[choice_port] <= 1'b1;
        offer_port_r         <= choice_port;
        for (int port = 0; port < NUM_PORTS; port++) begin
          after_r[port] <= (port > int'(choice_port));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      request_classes_r[port] <= class_map_t'(1) << i_deq_class[port];
    end
  end

  // Ready only on the chosen port, from its own class and queues
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_ready[port] = class_ready[port][i_deq_class[port]];
      o_deq_ready[port] = offer_r[port] && i_enable && !i_stall && i_deq_valid[port] &&
          i_walker_idle[port] && port_ready[port];
    end
  end

  // Give every head its final length if its writer ends now, ahead of the class select, so
  // that the late class request only drives the last multiplexer
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      logic ending;
      ending = i_notify && i_head_bound[queue] && (i_head_copy[queue].src_port == i_notice.src_port);
      final_copy[queue] = i_head_copy[queue];
      final_bound[queue] = i_head_bound[queue] && !ending;
      if (ending) begin
        final_copy[queue].length        = i_notice.length;
        final_copy[queue].aborted       = i_notice.aborted;
        final_copy[queue].ingress_cells = i_notice.ingress_cells[queue/NUM_CLASSES];
        if (i_notice.cut[queue/NUM_CLASSES]) begin
          final_copy[queue].length = length_t'(i_notice.cut_cells[queue/NUM_CLASSES]) << CELL_SHIFT;
          final_copy[queue].aborted = 1'b1;
          final_copy[queue].cut = 1'b1;
          final_copy[queue].charged_cells = i_notice.charged_cells[queue/NUM_CLASSES];
        end
      end
    end
  end

  // Hand each port its own head, selected by class among the port's own queues so that the
  // index stays within them
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      copy_t      [NUM_CLASSES-1:0] own_copy;
      class_map_t                   own_fetch;
      page_t      [NUM_CLASSES-1:0] own_entry;
      copy_t      [NUM_CLASSES-1:0] own_final_copy;
      class_map_t                   own_final_bound;
      own_copy               = i_head_copy[port*NUM_CLASSES+:NUM_CLASSES];
      own_fetch              = i_head_fetch[port*NUM_CLASSES+:NUM_CLASSES];
      own_entry              = i_head_entry[port*NUM_CLASSES+:NUM_CLASSES];
      own_final_copy         = final_copy[port*NUM_CLASSES+:NUM_CLASSES];
      own_final_bound        = final_bound[port*NUM_CLASSES+:NUM_CLASSES];
      port_copy[port]        = own_copy[i_deq_class[port]];
      port_fetch[port]       = own_fetch[i_deq_class[port]];
      port_entry[port]       = own_entry[i_deq_class[port]];
      o_walk[port].copy      = own_final_copy[i_deq_class[port]];
      o_walk[port].class_id  = i_deq_class[port];
      o_walk[port].scheduled = i_class_scheduled[i_deq_class[port]];
      o_walk[port].bound     = own_final_bound[i_deq_class[port]];
    end
  end

  assign o_walk_valid = o_deq_ready;

  // Decode the granted queue from each port's own ready and class
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
        o_grant_queues[queue_of(PORT_W'(port), CLASS_W'(class_id))] = o_deq_ready[port] &&
            (i_deq_class[port] == CLASS_W'(class_id));
      end
    end
  end

  // Select the granted head by the registered choice, not by the grant
  always_comb begin
    o_grant_head   = '0;
    o_grant_shared = 1'b0;
    o_grant_fetch  = 1'b0;
    o_grant_entry  = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (offer_r[port]) begin
        o_grant_head |= port_copy[port].head;
        o_grant_shared |= port_copy[port].shared;
        o_grant_fetch |= port_fetch[port];
        o_grant_entry |= port_entry[port];
      end
    end
  end

  assign o_grant_valid = (o_deq_ready != '0);
  assign o_grant_port  = offer_port_r;

  // Select the chosen port's class by comparing every port
  always_comb begin
    offer_class = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (offer_port_r == PORT_W'(port)) begin
        offer_class = i_deq_class[port];
      end
    end
  end

  assign o_grant_queue = queue_of(offer_port_r, offer_class);

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_one_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(offer_r))
  else $error("%m: more than one port chosen");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(o_deq_ready))
  else $error("%m: more than one grant in a cycle");

  a_grant_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (o_deq_ready != '0) |-> i_enable && !i_stall)
  else $error("%m: grant while closed or without pool room");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_grant_valid |-> i_deq_valid[o_grant_port] && i_walker_idle[o_grant_port] && offer_r[o_grant_port])
  else $error("%m: grant without a request, an idle walker or the choice");

  a_grant_not_flushing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) (o_grant_queues & i_head_flushing) == '0)
  else $error("%m: grant of a queue being flushed");

  a_granted_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_grant_queues == (o_grant_valid ? (NUM_QUEUES'(1) << o_grant_queue) : '0))
  else $error("%m: granted queue decode off the grant");
`endif

endmodule
