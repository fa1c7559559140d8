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

  // Hold the write data in one register shared by all banks
  cell_data_t write_data_r;

  always_ff @(posedge i_clk) begin
    if (i_write_valid) begin
      write_data_r <= i_write_data;
    end
  end

  // Bank slices: arbiter, macros and bank read register
  logic       [NUM_BANKS-1:0][NUM_PORTS-1:0] read_grant;
  logic       [NUM_BANKS-1:0][NUM_PORTS-1:0] data_port;
  cell_data_t [NUM_BANKS-1:0]                bank_data;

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
        .i_write_valid     (i_write_valid),
        .i_write_page      (i_write_page),
        .i_write_data      (write_data_r),
        .i_read_valid      (i_read_valid),
        .i_read_page       (i_read_page),
        .i_read_prio       (i_read_prio),
        .o_read_grant      (read_grant[bank]),
        .o_data_port       (data_port[bank]),
        .o_data            (bank_data[bank]),
        .o_light_sleep     (o_light_sleep[bank]),
        .o_access          (o_access[bank]),
        .o_busy            (o_busy[bank])
    );
  end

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

  // Read pipeline: grant, macro access, macro output, bank register, port register
  localparam int SLICE_READ_LATENCY = 3;
  localparam int RETURN_LATENCY = 1;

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
  // Name the write and read handshakes for the checks
  bank_t                write_bank;
  logic [NUM_PORTS-1:0] read_accept;

  assign write_bank  = page_bank(i_write_page);
  assign read_accept = i_read_valid & o_read_ready;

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

    // A read is granted by one bank only
    a_one_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        $onehot0(port_bank[port]))
    else $error("%m: read of port %0d granted by several banks", port);
  end
  // verilog_format: on

endmodule
