// Bank read return routing

module ism_bank_return
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Registered read data of every bank and the port it returns to
    input logic       [NUM_BANKS-1:0][NUM_PORTS-1:0] i_data_port,
    input cell_data_t [NUM_BANKS-1:0]                i_data,

    // Read returns per egress port
    output logic       [NUM_PORTS-1:0] o_read_rvalid,
    output cell_data_t [NUM_PORTS-1:0] o_read_data
);

  // Route each bank register to its port
  logic       [NUM_PORTS-1:0] rvalid_nxt;
  cell_data_t [NUM_PORTS-1:0] read_data_nxt;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      rvalid_nxt[port]    = 1'b0;
      read_data_nxt[port] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        rvalid_nxt[port] |= i_data_port[bank][port];
        read_data_nxt[port] |= i_data_port[bank][port] ? i_data[bank] : '0;
      end
    end
  end

  // Register the data again at the port
  logic       [NUM_PORTS-1:0] rvalid_r;
  cell_data_t [NUM_PORTS-1:0] read_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= '0;
    end else begin
      rvalid_r <= rvalid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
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
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_checks
    logic       [NUM_BANKS-1:0] sources;
    cell_data_t                 source_data;
    cell_data_t                 source_data_r;

    always_comb begin
      source_data = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        sources[bank] = i_data_port[bank][port];
        if (sources[bank]) begin
          source_data = i_data[bank];
        end
      end
    end

    // Keep the data of the source bank for the check in the next cycle
    always_ff @(posedge i_clk) begin
      source_data_r <= source_data;
    end

    // At most one bank returns to a port in a cycle
    a_one_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        $onehot0(sources))
    else $error("%m: several banks return to port %0d", port);

    // The port register takes the data of its bank one cycle later
    a_return_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        rvalid_nxt[port] |=> o_read_rvalid[port] &&
            (o_read_data[port] === source_data_r))
    else $error("%m: port %0d did not take the data of its bank", port);
  end
  // verilog_format: on

endmodule
