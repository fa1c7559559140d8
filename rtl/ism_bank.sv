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

  // Steer requests to banks by priority
  logic   [NUM_BANKS-1:0][NUM_PORTS-1:0] first_request;
  logic   [NUM_BANKS-1:0][NUM_PORTS-1:0] scheduled_request;
  logic   [NUM_BANKS-1:0][NUM_PORTS-1:0] best_effort_request;
  logic   [NUM_BANKS-1:0][NUM_PORTS-1:0] read_grant;
  index_t [NUM_PORTS-1:0]                read_index;
  logic   [NUM_BANKS-1:0]                write_hit;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      read_index[port] = page_index(i_read_page[port]);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        first_request[bank][port] = i_read_valid[port] &&
            (page_bank(i_read_page[port]) == BANK_W'(bank)) &&
            (i_read_prio[port] == READ_PRIO_FIRST);
        scheduled_request[bank][port] = i_read_valid[port] &&
            (page_bank(i_read_page[port]) == BANK_W'(bank)) &&
            (i_read_prio[port] == READ_PRIO_SCHEDULED);
        best_effort_request[bank][port] = i_read_valid[port] &&
            (page_bank(i_read_page[port]) == BANK_W'(bank)) &&
            (i_read_prio[port] == READ_PRIO_BEST_EFFORT);
      end
    end
  end

  // Keep the write decode apart from the read decode, so no false loop forms through o_write_ready
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      write_hit[bank] = i_write_valid && (page_bank(i_write_page) == BANK_W'(bank));
    end
  end

  // Arbiters and memories
  logic       [NUM_BANKS-1:0] memory_enable;
  logic       [NUM_BANKS-1:0] memory_write;
  index_t     [NUM_BANKS-1:0] memory_index;
  logic       [NUM_BANKS-1:0] memory_enable_r;
  logic       [NUM_BANKS-1:0] memory_write_r;
  index_t     [NUM_BANKS-1:0] memory_index_r;
  cell_data_t                 write_data_r;
  cell_data_t [NUM_BANKS-1:0] memory_rdata;
  logic       [NUM_BANKS-1:0] light_sleep;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    ism_bank_arbiter u_arbiter (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_shutdown           (i_shutdown[bank]),
        .i_write_wait         (i_write_wait[bank]),
        .i_light_sleep_idle   (i_light_sleep_idle),
        .i_first_request      (first_request[bank]),
        .i_scheduled_request  (scheduled_request[bank]),
        .i_best_effort_request(best_effort_request[bank]),
        .i_read_index         (read_index),
        .o_read_grant         (read_grant[bank]),
        .i_write_hit          (write_hit[bank]),
        .i_write_index        (page_index(i_write_page)),
        .o_write_ready        (o_write_ready[bank]),
        .o_memory_enable      (memory_enable[bank]),
        .o_memory_write       (memory_write[bank]),
        .o_memory_index       (memory_index[bank]),
        .o_light_sleep        (light_sleep[bank])
    );

    ism_sram_1rw #(
        .DEPTH(PAGES_PER_BANK),
        .WIDTH(CELL_W)
    ) u_sram (
        .i_clk        (i_clk),
        .i_enable     (memory_enable_r[bank]),
        .i_write      (memory_write_r[bank]),
        .i_addr       (memory_index_r[bank]),
        .i_wdata      (write_data_r),
        .o_rdata      (memory_rdata[bank]),
        .i_light_sleep(light_sleep[bank]),
        .i_shutdown   (i_shutdown[bank])
    );
  end

  // Access the macros a cycle after the arbiter decides, from flops.
  // Reads and writes take the same extra stage, so bank order is kept.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      memory_enable_r <= '0;
      memory_write_r  <= '0;
    end else begin
      memory_enable_r <= memory_enable;
      memory_write_r  <= memory_write;
    end
  end

  always_ff @(posedge i_clk) begin
    memory_index_r <= memory_index;
  end

  // Hold the write data in one register shared by all banks
  always_ff @(posedge i_clk) begin
    if (i_write_valid) begin
      write_data_r <= i_write_data;
    end
  end

  assign o_light_sleep = light_sleep;

  // Accept at most one read per port
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] port_bank;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        port_bank[port][bank] = read_grant[bank][port];
      end
      o_read_ready[port] = (port_bank[port] != '0);
    end
  end

  // Read pipeline: grant, macro access, return register
  if (BANK_READ_LATENCY != 3) begin : g_latency_check
    $error("ism_bank returns read data in 3 cycles, BANK_READ_LATENCY is %0d", BANK_READ_LATENCY);
  end

  logic       [NUM_PORTS-1:0]                read_issue_r;
  logic       [NUM_PORTS-1:0]                read_access_r;
  logic       [NUM_PORTS-1:0]                read_rvalid_r;
  logic       [NUM_PORTS-1:0][NUM_BANKS-1:0] read_bank_r;
  logic       [NUM_PORTS-1:0][NUM_BANKS-1:0] read_source_r;
  cell_data_t [NUM_PORTS-1:0]                read_data_r;
  cell_data_t [NUM_PORTS-1:0]                read_data_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_issue_r  <= '0;
      read_access_r <= '0;
      read_rvalid_r <= '0;
    end else begin
      read_issue_r  <= o_read_ready;
      read_access_r <= read_issue_r;
      read_rvalid_r <= read_access_r;
    end
  end

  // Carry the source bank of each read to its macro output
  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (o_read_ready[port]) begin
        read_bank_r[port] <= port_bank[port];
      end
      if (read_issue_r[port]) begin
        read_source_r[port] <= read_bank_r[port];
      end
    end
  end

  // Return data through a per-port mux
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      read_data_nxt[port] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        read_data_nxt[port] |= read_source_r[port][bank] ? memory_rdata[bank] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (read_access_r[port]) begin
        read_data_r[port] <= read_data_nxt[port];
      end
    end
  end

  assign o_read_rvalid = read_rvalid_r;
  assign o_read_data = read_data_r;

  // Report accesses
  assign o_access = memory_enable_r;

  // Report requests and reads still in the pipeline of each bank
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_busy[bank] = (first_request[bank] != '0) || (scheduled_request[bank] != '0) ||
          (best_effort_request[bank] != '0) || write_hit[bank] || memory_enable_r[bank];
      for (int port = 0; port < NUM_PORTS; port++) begin
        o_busy[bank] |= (read_issue_r[port] && read_bank_r[port][bank]) ||
            (read_access_r[port] && read_source_r[port][bank]);
      end
    end
  end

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
  // Name the write and read handshakes for the checks
  bank_t                 write_bank;
  bank_t [NUM_PORTS-1:0] read_bank;
  logic  [NUM_PORTS-1:0] read_accept;

  assign write_bank  = page_bank(i_write_page);
  assign read_accept = i_read_valid & o_read_ready;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      read_bank[port] = page_bank(i_read_page[port]);
    end
  end

  // Writes only go to ready banks
  a_write_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_write_valid |-> o_write_ready[write_bank])
  else $error("%m: write to bank %0d without ready", write_bank);

  // A write issued to a ready bank is decided in that cycle
  a_write_performed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_write_valid && o_write_ready[write_bank] |->
          memory_enable[write_bank] && memory_write[write_bank] &&
          (memory_index[write_bank] == page_index(i_write_page)))
  else $error("%m: write to a ready bank not performed");

  // The macro takes the write from the registers in the next cycle. The data is compared with
  // case equality because the bytes past the end of a frame are never written and may be unknown.
  a_write_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_write_valid && o_write_ready[write_bank] |=>
          memory_enable_r[$past(write_bank)] && memory_write_r[$past(write_bank)] &&
          (memory_index_r[$past(write_bank)] == $past(page_index(i_write_page))) &&
          (write_data_r === $past(i_write_data)))
  else $error("%m: registered write not performed in the next cycle");

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_checks
    // One access per bank per cycle
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        $onehot0({memory_write[bank] && write_hit[bank], read_grant[bank]}))
    else $error("%m: more than one access to bank %0d", bank);

    // No read decided in light sleep and no access in shutdown. A write may be decided in light
    // sleep, as the bank is awake when the registered write reaches the macro.
    a_no_access_asleep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        memory_enable[bank] |-> (memory_write[bank] || !light_sleep[bank]) && !i_shutdown[bank])
    else $error("%m: access to sleeping or shut-down bank %0d", bank);

    // The macro is still awake when the registered access reaches it
    a_registered_access_awake :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        memory_enable_r[bank] |-> !light_sleep[bank] && !i_shutdown[bank])
    else $error("%m: registered access to sleeping or shut-down bank %0d", bank);

    // Writes never wait behind a first or scheduled read
    a_write_ready_cone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        o_write_ready[bank] |-> (first_request[bank] == '0) && (scheduled_request[bank] == '0))
    else $error("%m: bank %0d write ready with a priority read waiting", bank);
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_checks
    // Read data returns exactly BANK_READ_LATENCY cycles after acceptance
    a_read_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        read_accept[port] |-> ##BANK_READ_LATENCY o_read_rvalid[port])
    else $error("%m: read data of port %0d late or missing", port);

    a_read_no_spurious :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        o_read_rvalid[port] |-> $past(read_accept[port], BANK_READ_LATENCY))
    else $error("%m: read data of port %0d without a request", port);

    // A read granted while the same page's write waits in the registers returns the new data
    a_read_after_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        read_accept[port] && memory_enable_r[read_bank[port]] && memory_write_r[read_bank[port]] &&
            (memory_index_r[read_bank[port]] == read_index[port])
        |-> ##BANK_READ_LATENCY (o_read_data[port] == $past(write_data_r, BANK_READ_LATENCY)))
    else $error("%m: read of port %0d missed the write one cycle ahead of it", port);

    // A read is granted by one bank only
    a_one_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        $onehot0(port_bank[port]))
    else $error("%m: read of port %0d granted by several banks", port);
  end
  // verilog_format: on

endmodule
