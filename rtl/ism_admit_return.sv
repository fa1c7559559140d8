// Charge return staging

module ism_admit_return
  import ism_pkg::*;
#(
    parameter int QUEUE_RELEASE_W = CELL_COUNT_W + 2,
    parameter int PORT_RELEASE_W  = CELL_COUNT_W + 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Walker finishes, one per egress port, and flush
    input logic    [NUM_PORTS-1:0] i_return_valid,
    input charge_t [NUM_PORTS-1:0] i_return,
    input logic                    i_flush_return_valid,
    input charge_t                 i_flush_return,

    // Copy cut at admission
    input logic    i_cut_return_valid,
    input charge_t i_cut_return,

    // Sums per queue and per ingress port, two cycles after the return
    output logic [NUM_QUEUES-1:0][QUEUE_RELEASE_W-1:0] o_queue_release,
    output logic [ NUM_PORTS-1:0][ PORT_RELEASE_W-1:0] o_port_release
);

  localparam int NUM_TERMS = NUM_PORTS + 2;
  localparam int TREE_LEVELS = $clog2(NUM_TERMS);

  typedef logic [QUEUE_RELEASE_W-1:0] queue_release_t;
  typedef logic [PORT_RELEASE_W-1:0] port_release_t;

  logic           [ NUM_PORTS-1:0]                return_valid_r;
  charge_t        [ NUM_PORTS-1:0]                return_r;
  logic                                           flush_return_valid_r;
  charge_t                                        flush_return_r;
  logic                                           cut_return_valid_r;
  charge_t                                        cut_return_r;
  logic           [NUM_QUEUES-1:0]                flush_queue_hit_r;
  logic           [NUM_QUEUES-1:0]                cut_queue_hit_r;
  port_map_t                                      flush_port_hit_r;
  port_map_t                                      cut_port_hit_r;
  queue_release_t [NUM_QUEUES-1:0]                queue_release_r;
  queue_release_t [NUM_QUEUES-1:0]                queue_release_nxt;
  port_release_t  [ NUM_PORTS-1:0][NUM_TERMS-1:0] port_term;
  port_release_t  [ NUM_PORTS-1:0]                port_release_r;
  port_release_t  [ NUM_PORTS-1:0]                port_release_nxt;
  logic                                           release_now;
  logic                                           release_any_r;
  logic                                           release_load;
  logic                                           release_clk;

  // Register the returns before any sum, since they arrive late from the egress handshake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_valid_r       <= '0;
      flush_return_valid_r <= 1'b0;
      cut_return_valid_r   <= 1'b0;
    end else begin
      return_valid_r       <= i_return_valid;
      flush_return_valid_r <= i_flush_return_valid;
      cut_return_valid_r   <= i_cut_return_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    return_r       <= i_return;
    flush_return_r <= i_flush_return;
    cut_return_r   <= i_cut_return;
  end

  // Decode the queue and source port of the flush and cut returns ahead of their register, since
  // either can meet a walker's return on one queue and the three-term sum leaves no time for a compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_queue_hit_r <= '0;
      cut_queue_hit_r   <= '0;
      flush_port_hit_r  <= '0;
      cut_port_hit_r    <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        flush_queue_hit_r[queue] <= i_flush_return_valid && (i_flush_return.queue_id == queue_t'(queue));
        cut_queue_hit_r[queue] <= i_cut_return_valid && (i_cut_return.queue_id == queue_t'(queue));
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        flush_port_hit_r[port] <= i_flush_return_valid && (i_flush_return.src_port == port_t'(port));
        cut_port_hit_r[port] <= i_cut_return_valid && (i_cut_return.src_port == port_t'(port));
      end
    end
  end

  // Sum cells per queue, where only the port's own walker, the flush and a cut can meet
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_release_nxt[queue] = '0;
      if (return_valid_r[queue/NUM_CLASSES] && (return_r[queue/NUM_CLASSES].queue_id == queue_t'(queue))) begin
        queue_release_nxt[queue] = queue_release_t'(return_r[queue/NUM_CLASSES].cells);
      end
      if (flush_queue_hit_r[queue]) begin
        queue_release_nxt[queue] = queue_release_nxt[queue] + queue_release_t'(flush_return_r.cells);
      end
      if (cut_queue_hit_r[queue]) begin
        queue_release_nxt[queue] = queue_release_nxt[queue] + queue_release_t'(cut_return_r.cells);
      end
    end
  end

  // Pick the ingress cells of every walker, the flush and a cut for each source port
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int walker = 0; walker < NUM_PORTS; walker++) begin
        port_term[port][walker] = (return_valid_r[walker] && (return_r[walker].src_port == port_t'(port))) ?
            port_release_t'(return_r[walker].ingress_cells) : '0;
      end
      port_term[port][NUM_PORTS] = flush_port_hit_r[port] ? port_release_t'(flush_return_r.ingress_cells) : '0;
      port_term[port][NUM_PORTS+1] = cut_port_hit_r[port] ? port_release_t'(cut_return_r.ingress_cells) : '0;
    end
  end

  // Sum the terms of each port in a balanced tree, since a chain of adds misses the clock
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_release_t [NUM_TERMS-1:0] partial;
      partial = port_term[port];
      for (int level = 0; level < TREE_LEVELS; level++) begin
        for (int term = 0; term + (1 << level) < NUM_TERMS; term += 2 << level) begin
          partial[term] = partial[term] + partial[term+(1<<level)];
        end
      end
      port_release_nxt[port] = partial[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_release_r <= '0;
    end else begin
      port_release_r <= port_release_nxt;
    end
  end

  // Clock the queue sums only in a cycle with a return and in the one after it, since they are
  // zero in every other cycle
  assign release_now  = (return_valid_r != '0) || flush_return_valid_r || cut_return_valid_r;
  assign release_load = !i_rst_n || release_now || release_any_r;

  ism_clock_gate u_release_clock_gate (
      .i_clk        (i_clk),
      .i_enable     (release_load),
      .i_test_enable(1'b0),
      .o_gclk       (release_clk)
  );

  always_ff @(posedge release_clk) begin
    if (!i_rst_n) begin
      queue_release_r <= '0;
    end else begin
      queue_release_r <= queue_release_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_any_r <= 1'b0;
    end else begin
      release_any_r <= release_now;
    end
  end

  assign o_queue_release = queue_release_r;
  assign o_port_release  = port_release_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  logic [NUM_PORTS-1:0] walker_foreign;
  logic [NUM_PORTS-1:0] walker_bad_port;

  always_comb begin
    for (int walker = 0; walker < NUM_PORTS; walker++) begin
      walker_foreign[walker] = i_return_valid[walker]
          && (int'(i_return[walker].queue_id) / NUM_CLASSES != walker);
      walker_bad_port[walker] = i_return_valid[walker]
          && (int'(i_return[walker].src_port) >= NUM_PORTS);
    end
  end

  // Check the tree against a plain sum of the same terms
  port_release_t [NUM_PORTS-1:0] port_release_sum;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_release_sum[port] = '0;
      for (int term = 0; term < NUM_TERMS; term++) begin
        port_release_sum[port] += port_term[port][term];
      end
    end
  end

  a_port_release_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) port_release_nxt == port_release_sum)
  else $error("%m: per-port release tree differs from the sum of its terms");

  a_walker_own_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) walker_foreign == '0)
  else $error("%m: walker returned charges of a queue of another port");

  a_walker_source_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) walker_bad_port == '0)
  else $error("%m: return from a source port outside the build");

  a_flush_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_flush_return_valid |-> int'(i_flush_return.queue_id) < NUM_QUEUES
      && int'(i_flush_return.src_port) < NUM_PORTS)
  else $error("%m: flush return outside the build");

  a_hits_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (flush_queue_hit_r == (flush_return_valid_r ? NUM_QUEUES'(1) << flush_return_r.queue_id : '0)) &&
      (cut_queue_hit_r == (cut_return_valid_r ? NUM_QUEUES'(1) << cut_return_r.queue_id : '0)) &&
      (flush_port_hit_r == (flush_return_valid_r ? NUM_PORTS'(1) << flush_return_r.src_port : '0)) &&
      (cut_port_hit_r == (cut_return_valid_r ? NUM_PORTS'(1) << cut_return_r.src_port : '0)))
  else $error("%m: decoded flush or cut return differs from its register");

  a_cut_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_cut_return_valid |-> int'(i_cut_return.queue_id) < NUM_QUEUES
      && int'(i_cut_return.src_port) < NUM_PORTS)
  else $error("%m: cut return outside the build");

  a_release_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !release_any_r |-> queue_release_r == '0)
  else $error("%m: queue release sums held while no return came in");
`endif

endmodule
