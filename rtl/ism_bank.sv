// Packet data banks

module ism_bank
  import ism_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [NUM_BANKS-1:0] i_shutdown,
    input logic [NUM_BANKS-1:0] i_write_wait,
    input logic [         15:0] i_light_sleep_idle,

    // Cell writes
    output logic       [NUM_BANKS-1:0] o_write_ready,
    output logic       [NUM_BANKS-1:0] o_write_asleep,
    input  logic                       i_write_valid,
    input  page_t                      i_write_page,
    input  cell_data_t                 i_write_data,

    // Cell reads per egress port
    input  logic       [NUM_PORTS-1:0] i_read_valid,
    input  page_t      [NUM_PORTS-1:0] i_read_page,
    input  read_prio_e [NUM_PORTS-1:0] i_read_prio,
    output logic       [NUM_PORTS-1:0] o_read_ready,
    output logic       [NUM_PORTS-1:0] o_read_rvalid,
    output cell_data_t [NUM_PORTS-1:0] o_read_data,

    // Status
    output logic [NUM_BANKS-1:0] o_light_sleep,
    output logic [NUM_BANKS-1:0] o_access,
    output logic [NUM_BANKS-1:0] o_busy
);

  // Hold the write data in one register shared by all banks
  cell_data_t write_data_r;

  always_ff @(posedge i_clk) begin
    if (i_write_valid) begin
      write_data_r <= i_write_data;
    end
  end

  // Read slots, two per port: a head that the arbiters see and a spare behind it. Both are
  // flops, so the arbiters and every ready answer from registers.
  logic       [NUM_PORTS-1:0]                read_accept;
  logic       [NUM_PORTS-1:0]                read_pop;
  logic       [NUM_PORTS-1:0]                head_valid_r;
  logic       [NUM_PORTS-1:0]                head_load;
  logic       [NUM_PORTS-1:0][NUM_BANKS-1:0] head_hit_r;
  index_t     [NUM_PORTS-1:0]                head_index_r;
  read_prio_e [NUM_PORTS-1:0]                head_prio_r;
  logic       [NUM_PORTS-1:0][NUM_BANKS-1:0] load_hit;
  read_prio_e [NUM_PORTS-1:0]                load_prio;
  logic       [NUM_PORTS-1:0]                spare_valid_r;
  page_t      [NUM_PORTS-1:0]                spare_page_r;
  read_prio_e [NUM_PORTS-1:0]                spare_prio_r;
  logic       [NUM_PORTS-1:0]                spare_valid_nxt;
  bank_t      [NUM_PORTS-1:0]                spare_bank_nxt;

  function automatic logic [NUM_BANKS-1:0] bank_select(page_t page);
    return NUM_BANKS'(1) << page_bank(page);
  endfunction

  assign o_read_ready = ~spare_valid_r;
  assign read_accept  = i_read_valid & o_read_ready;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_slot
    logic head_from_spare;

    // Refill the head from the spare first, so reads leave in the order they came
    assign head_load[port] = !head_valid_r[port] || read_pop[port];
    assign head_from_spare = head_load[port] && spare_valid_r[port];

    // Name the bank and priority that a refill takes, which the slices also sort for their write
    // ready. The late refill choice then selects between these and the present head.
    logic       [NUM_BANKS-1:0] hit_nxt;
    read_prio_e                 prio_nxt;

    always_comb begin
      if (spare_valid_r[port]) begin
        load_hit[port]  = bank_select(spare_page_r[port]);
        load_prio[port] = spare_prio_r[port];
      end else begin
        load_hit[port]  = read_accept[port] ? bank_select(i_read_page[port]) : '0;
        load_prio[port] = i_read_prio[port];
      end
    end

    assign hit_nxt  = head_load[port] ? load_hit[port] : head_hit_r[port];
    assign prio_nxt = head_load[port] ? load_prio[port] : head_prio_r[port];

    // Name the next spare's bank, for the registered busy flags. A spare that stays keeps its page,
    // and a new one takes the read of this cycle.
    page_t next_spare_page;

    assign next_spare_page       = spare_valid_r[port] ? spare_page_r[port] : i_read_page[port];
    assign spare_valid_nxt[port] = (read_accept[port] || spare_valid_r[port]) && !head_load[port];
    assign spare_bank_nxt[port]  = page_bank(next_spare_page);

    // A read is taken only while the spare is empty, so it goes to the head if that moves on and to
    // the spare otherwise
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_valid_r[port]  <= 1'b0;
        head_hit_r[port]    <= '0;
        spare_valid_r[port] <= 1'b0;
      end else begin
        if (head_from_spare) begin
          head_valid_r[port] <= 1'b1;
        end else if (head_load[port]) begin
          head_valid_r[port] <= read_accept[port];
        end
        head_hit_r[port] <= hit_nxt;
        spare_valid_r[port] <= spare_valid_nxt[port];
      end
    end

    always_ff @(posedge i_clk) begin
      if (head_from_spare) begin
        head_index_r[port] <= page_index(spare_page_r[port]);
      end else if (head_load[port]) begin
        head_index_r[port] <= page_index(i_read_page[port]);
      end
      head_prio_r[port] <= prio_nxt;
      if (read_accept[port] && !head_load[port]) begin
        spare_page_r[port] <= i_read_page[port];
        spare_prio_r[port] <= i_read_prio[port];
      end
    end
  end

  // Steer the slot heads to their banks
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] read_request;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] load_request;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] read_arrival;
  logic [NUM_BANKS-1:0]                spare_busy;

  always_comb begin
    spare_busy = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        read_request[bank][port] = head_hit_r[port][bank];
        read_arrival[bank][port] = read_accept[port] &&
            (page_bank(i_read_page[port]) == BANK_W'(bank));
        spare_busy[bank] |= spare_valid_r[port] && (page_bank(spare_page_r[port]) == BANK_W'(bank));
      end
    end
  end

  // Steer the refills and next spares apart, as the refill choice follows the grants of the present
  // heads
  logic [NUM_BANKS-1:0] next_spare_busy;

  always_comb begin
    next_spare_busy = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        load_request[bank][port] = load_hit[port][bank];
        next_spare_busy[bank] |= spare_valid_nxt[port] && (spare_bank_nxt[port] == BANK_W'(bank));
      end
    end
  end

  // Bank slices: arbiter, macros and bank read register
  logic       [NUM_BANKS-1:0][NUM_PORTS-1:0] read_grant;
  logic       [NUM_BANKS-1:0]                read_open;
  logic       [NUM_BANKS-1:0]                best_effort_open;
  logic       [NUM_BANKS-1:0][NUM_PORTS-1:0] rr_mask;
  logic       [NUM_BANKS-1:0][NUM_PORTS-1:0] data_port;
  cell_data_t [NUM_BANKS-1:0]                bank_data;
  logic       [NUM_BANKS-1:0]                slice_busy;
  logic       [NUM_BANKS-1:0]                slice_next_busy;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    ism_bank_slice #(
        .BANK(bank)
    ) u_slice (
        .i_clk             (i_clk),
        .i_rst_n           (i_rst_n),
        .i_shutdown        (i_shutdown[bank]),
        .i_write_wait      (i_write_wait[bank]),
        .i_light_sleep_idle(i_light_sleep_idle),
        .o_write_ready     (o_write_ready[bank]),
        .o_write_asleep    (o_write_asleep[bank]),
        .i_write_valid     (i_write_valid),
        .i_write_page      (i_write_page),
        .i_write_data      (write_data_r),
        .i_read_request    (read_request[bank]),
        .i_read_index      (head_index_r),
        .i_read_prio       (head_prio_r),
        .i_head_load       (head_load),
        .i_load_request    (load_request[bank]),
        .i_load_prio       (load_prio),
        .i_read_arrival    (read_arrival[bank] != '0),
        .o_read_grant      (read_grant[bank]),
        .o_read_open       (read_open[bank]),
        .o_best_effort_open(best_effort_open[bank]),
        .o_rr_mask         (rr_mask[bank]),
        .o_data_port       (data_port[bank]),
        .o_data            (bank_data[bank]),
        .o_light_sleep     (o_light_sleep[bank]),
        .o_access          (o_access[bank]),
        .o_busy            (slice_busy[bank]),
        .o_next_busy       (slice_next_busy[bank])
    );
  end

  // Register the busy flags from the next cycle's slices and spares. A read waiting in a spare slot
  // counts as pending in its bank.
  logic [NUM_BANKS-1:0] busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= slice_next_busy | next_spare_busy;
    end
  end

  assign o_busy = busy_r;

  // Decide each head's grant again here, from its own bank's state and the heads that share the
  // bank, and free the slot head by it. The arbiters' grants pass the priority sort and the round
  // robin and then meet in an OR over every bank, which was too late for the refill choice that
  // the registered write ready and busy flags of every bank take.
  logic [NUM_PORTS-1:0] head_first;
  logic [NUM_PORTS-1:0] head_scheduled;
  logic [NUM_PORTS-1:0] head_best_effort;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      head_first[port]       = (head_prio_r[port] == READ_PRIO_FIRST);
      head_scheduled[port]   = (head_prio_r[port] == READ_PRIO_SCHEDULED);
      head_best_effort[port] = (head_prio_r[port] == READ_PRIO_BEST_EFFORT);
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_pop
    logic                 open;
    logic                 best_effort_ok;
    logic [NUM_PORTS-1:0] mask;
    logic [NUM_PORTS-1:0] same_bank;
    logic [NUM_PORTS-1:0] higher;
    logic [NUM_PORTS-1:0] level;
    logic [NUM_PORTS-1:0] earlier;
    logic [NUM_PORTS-1:0] beaten;

    // Take the state of the head's bank
    always_comb begin
      mask = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        mask |= head_hit_r[port][bank] ? rr_mask[bank] : '0;
      end
    end

    assign open           = ((head_hit_r[port] & read_open) != '0);
    assign best_effort_ok = ((head_hit_r[port] & best_effort_open) != '0);

    // Find the heads in the same bank that the arbiter takes first: a higher priority, or the same
    // priority and earlier in the round robin
    always_comb begin
      for (int other = 0; other < NUM_PORTS; other++) begin
        same_bank[other] = ((head_hit_r[port] & head_hit_r[other]) != '0);
        higher[other] = (head_first[other] && !head_first[port]) ||
            (head_scheduled[other] && head_best_effort[port]);
        level[other] = (head_first[other] && head_first[port]) ||
            (head_scheduled[other] && head_scheduled[port]) ||
            (head_best_effort[other] && head_best_effort[port]);
        earlier[other] = (mask[other] && !mask[port]) ||
            ((mask[other] == mask[port]) && (other < port));
        beaten[other] = (other != port) && same_bank[other] &&
            (higher[other] || (level[other] && earlier[other]));
      end
    end

    assign read_pop[port] = (beaten == '0) &&
        (((head_first[port] || head_scheduled[port]) && open) ||
         (head_best_effort[port] && best_effort_ok));
  end

  // Grant at most one read per port
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] port_bank;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        port_bank[port][bank] = read_grant[bank][port];
      end
    end
  end

  // Read pipeline: grant, macro access, macro output, bank register, group copy, port register
  localparam int SLICE_READ_LATENCY = 3;
  localparam int RETURN_LATENCY = 2;

  if (BANK_READ_LATENCY != SLICE_READ_LATENCY + RETURN_LATENCY) begin : g_latency_check
    $error(
        "ism_bank returns read data in %0d cycles, BANK_READ_LATENCY is %0d",
        SLICE_READ_LATENCY + RETURN_LATENCY,
        BANK_READ_LATENCY
    );
  end

  // Route the bank registers to the ports
  ism_bank_return u_return (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_data_port  (data_port),
      .i_data       (bank_data),
      .o_read_rvalid(o_read_rvalid),
      .o_read_data  (o_read_data)
  );

  // Check only after the first reset, as simulation starts from random state
  logic checks_on;

`ifndef SYNTHESIS
  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );
`else
  assign checks_on = 1'b1;
`endif

  // verilog_format: off
  // Name the write handshake for the checks
  bank_t write_bank;

  assign write_bank = page_bank(i_write_page);

`ifndef SYNTHESIS
  // The registered busy flags equal the function of the present state that they replace
  a_busy_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_busy == (slice_busy | spare_busy))
  else $error("%m: registered busy %b, present state gives %b", o_busy, slice_busy | spare_busy);
`endif

  // Writes only go to ready banks
  a_write_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_write_valid |-> o_write_ready[write_bank])
  else $error("%m: write to bank %0d without ready", write_bank);

  // The shared register holds the data of the last write for its macro access. The data is
  // compared with case equality because the bytes past the end of a frame are never written and
  // may be unknown.
  a_write_data_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_write_valid |=> (write_data_r === $past(i_write_data)))
  else $error("%m: write data not registered");

  // Count the edges since reset up to the longest look-back below. The checks that look back wait
  // for it, so that none of them compares a value from before a reset.
  logic look_back_on;

`ifndef SYNTHESIS
  ism_look_back #(
      .DEPTH(BANK_READ_LATENCY)
  ) u_look_back (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (look_back_on)
  );
`else
  assign look_back_on = 1'b1;
`endif

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_checks
    // Track the reads of the slot apart from its own control, to catch a lost or doubled read
    logic [1:0] waiting_r;
    logic [1:0] occupancy;

`ifndef SYNTHESIS
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        waiting_r <= '0;
      end else begin
        waiting_r <= waiting_r + 2'(read_accept[port]) - 2'(read_pop[port]);
      end
    end
`else
    assign waiting_r = '0;
`endif

    assign occupancy = 2'(head_valid_r[port]) + 2'(spare_valid_r[port]);

    a_slot_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        occupancy == waiting_r)
    else $error("%m: read slot of port %0d holds %0d reads, %0d accepted and not granted",
                port, occupancy, waiting_r);

    // No overrun, and no spare without a head
    a_slot_no_overrun :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        read_accept[port] |-> !spare_valid_r[port])
    else $error("%m: read slot of port %0d overrun", port);

    a_slot_spare_behind_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        spare_valid_r[port] |-> head_valid_r[port])
    else $error("%m: read slot of port %0d has a spare without a head", port);

    // The head holds until it is granted, and the spare moves up unchanged
    a_slot_head_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        head_valid_r[port] && !read_pop[port] |=>
            head_valid_r[port] && $stable(head_hit_r[port]) && $stable(head_index_r[port])
            && $stable(head_prio_r[port]))
    else $error("%m: read slot head of port %0d changed before its grant", port);

    a_slot_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        read_pop[port] && spare_valid_r[port] |=>
            head_valid_r[port] && (head_hit_r[port] == bank_select($past(spare_page_r[port])))
            && (head_index_r[port] == page_index($past(spare_page_r[port])))
            && (head_prio_r[port] == $past(spare_prio_r[port])))
    else $error("%m: read slot of port %0d lost the order of its reads", port);

    a_slot_head_one_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        head_valid_r[port] ? $onehot(head_hit_r[port]) : (head_hit_r[port] == '0))
    else $error("%m: read slot head of port %0d steered to %b", port, head_hit_r[port]);

    // The walker holds a refused read unchanged
    a_read_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        i_read_valid[port] && !o_read_ready[port] |=>
            i_read_valid[port] && $stable(i_read_page[port]) && $stable(i_read_prio[port]))
    else $error("%m: read of port %0d changed while refused", port);

    // Read data returns exactly BANK_READ_LATENCY cycles after the grant
    a_read_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        read_pop[port] |-> ##BANK_READ_LATENCY o_read_rvalid[port])
    else $error("%m: read data of port %0d late or missing", port);

    a_read_no_spurious :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
        o_read_rvalid[port] |-> $past(read_pop[port], BANK_READ_LATENCY))
    else $error("%m: read data of port %0d without a request", port);

    // The head leaves its slot exactly when its bank grants it
    a_pop_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        read_pop[port] == (port_bank[port] != '0))
    else $error("%m: slot head of port %0d freed %b, granted by banks %b", port, read_pop[port],
                port_bank[port]);

    // A read is granted by one bank only
    a_one_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        $onehot0(port_bank[port]))
    else $error("%m: read of port %0d granted by several banks", port);
  end
  // verilog_format: on

endmodule
