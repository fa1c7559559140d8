// Bank read return of one port group

module ism_bank_return_group
  import ism_pkg::*;
#(
    parameter int PORTS = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registered read data of every bank and the ports of this group it returns to
    input logic       [NUM_BANKS-1:0][PORTS-1:0] i_data_port,
    input cell_data_t [NUM_BANKS-1:0]            i_data,

    // Read returns of the group's ports
    output logic       [PORTS-1:0] o_read_rvalid,
    output cell_data_t [PORTS-1:0] o_read_data
);

  // Copy every bank register into the group
  logic       [NUM_BANKS-1:0][PORTS-1:0] data_port_r;
  cell_data_t [NUM_BANKS-1:0]            copy_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_port_r <= '0;
    end else begin
      data_port_r <= i_data_port;
    end
  end

  // Load a bank's copy only when the bank returns a read to this group, through a clock gate for
  // each bank. The copy is read only in the cycle after such a load.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_copy
    logic       load;
    logic       copy_clk;
    cell_data_t data_r;

    assign load = (i_data_port[bank] != '0);

    ism_clock_gate u_clock_gate (
        .i_clk        (i_clk),
        .i_enable     (load),
        .i_test_enable(1'b0),
        .o_gclk       (copy_clk)
    );

    always_ff @(posedge copy_clk) begin
      data_r <= i_data[bank];
    end

    assign copy_data[bank] = data_r;
  end

  // Select the bank of each port
  logic       [PORTS-1:0] rvalid_nxt;
  cell_data_t [PORTS-1:0] read_data_nxt;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      rvalid_nxt[port]    = 1'b0;
      read_data_nxt[port] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        rvalid_nxt[port] |= data_port_r[bank][port];
        read_data_nxt[port] |= data_port_r[bank][port] ? copy_data[bank] : '0;
      end
    end
  end

  // Register the data at the port
  logic       [PORTS-1:0] rvalid_r;
  cell_data_t [PORTS-1:0] read_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= '0;
    end else begin
      rvalid_r <= rvalid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (rvalid_nxt[port]) begin
        read_data_r[port] <= read_data_nxt[port];
      end
    end
  end

  assign o_read_rvalid = rvalid_r;
  assign o_read_data   = read_data_r;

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
  for (genvar port = 0; port < PORTS; port++) begin : g_port_checks
    logic [NUM_BANKS-1:0] sources;
    logic [NUM_BANKS-1:0] copied_sources;

    always_comb begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        sources[bank]        = i_data_port[bank][port];
        copied_sources[bank] = data_port_r[bank][port];
      end
    end

    // At most one bank returns to a port in a cycle, at the group's inputs and in its copy
    a_one_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        $onehot0(sources))
    else $error("%m: several banks return to port %0d of the group", port);

    a_one_copied_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        $onehot0(copied_sources))
    else $error("%m: several copied banks return to port %0d of the group", port);
  end
  // verilog_format: on

endmodule
