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

  // Ports served by one group, and the group copy and port register of the return
  localparam int GROUP_PORTS = 3;
  localparam int NUM_GROUPS = (NUM_PORTS + GROUP_PORTS - 1) / GROUP_PORTS;
  localparam int RETURN_LATENCY = 2;

  // Split the crossbar by port groups. Each group is laid out on its own and takes its own copy
  // of every bank register, so no wire runs from a bank to a port within one cycle.
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    localparam int FIRST_PORT = group * GROUP_PORTS;
    localparam int PORTS = (NUM_PORTS - FIRST_PORT < GROUP_PORTS) ? NUM_PORTS - FIRST_PORT : GROUP_PORTS;

    logic [NUM_BANKS-1:0][PORTS-1:0] group_data_port;

    always_comb begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        group_data_port[bank] = i_data_port[bank][FIRST_PORT+:PORTS];
      end
    end

    ism_bank_return_group #(
        .PORTS(PORTS)
    ) u_group (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_data_port  (group_data_port),
        .i_data       (i_data),
        .o_read_rvalid(o_read_rvalid[FIRST_PORT+:PORTS]),
        .o_read_data  (o_read_data[FIRST_PORT+:PORTS])
    );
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
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_checks
    logic       [NUM_BANKS-1:0] sources;
    cell_data_t                 source_data;
    logic                       source_valid_r [RETURN_LATENCY];
    cell_data_t                 source_data_r  [RETURN_LATENCY];

    always_comb begin
      source_data = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        sources[bank] = i_data_port[bank][port];
        if (sources[bank]) begin
          source_data = i_data[bank];
        end
      end
    end

    // Delay the source bank's data to the cycle it must reach the port
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        source_valid_r <= '{default: 1'b0};
      end else begin
        source_valid_r[0] <= (sources != '0);
        for (int stage = 1; stage < RETURN_LATENCY; stage++) begin
          source_valid_r[stage] <= source_valid_r[stage-1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      source_data_r[0] <= source_data;
      for (int stage = 1; stage < RETURN_LATENCY; stage++) begin
        source_data_r[stage] <= source_data_r[stage-1];
      end
    end

    // The port takes the data of its bank RETURN_LATENCY cycles later, and nothing else
    a_return_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        source_valid_r[RETURN_LATENCY-1] |->
            o_read_rvalid[port] && (o_read_data[port] === source_data_r[RETURN_LATENCY-1]))
    else $error("%m: port %0d did not take the data of its bank", port);

    a_return_no_spurious :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        o_read_rvalid[port] |-> source_valid_r[RETURN_LATENCY-1])
    else $error("%m: port %0d returned data that no bank sent", port);
  end
  // verilog_format: on

endmodule
