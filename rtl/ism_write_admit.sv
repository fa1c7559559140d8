// Write pipeline admission slot

module ism_write_admit
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the port speeds matter to the admission slot
    input settings_t i_settings,
    /* verilator lint_on UNUSEDSIGNAL */

    // Picked cell
    input  logic                       i_pick_valid,
    input  port_t                      i_pick_port,
    output logic                       o_pick_enable,
    input  cell_data_t [NUM_PORTS-1:0] i_cell_data,
    input  cell_info_t [NUM_PORTS-1:0] i_cell_info,

    // Admitted cell
    output logic       o_valid,
    input  logic       i_ready,
    output port_t      o_port,
    output cell_data_t o_data,
    output cell_info_t o_info,
    output port_map_t  o_copies,
    output logic       o_speed_ok
);

  logic                                      admit_valid_r;
  logic                                      admit_valid_nxt;
  port_t                                     admit_port_r;
  cell_data_t                                admit_data_r;
  cell_info_t                                admit_info_r;
  logic                                      admit_advance;
  logic                                      pick_load;
  cell_data_t                                pick_data;
  cell_info_t                                pick_info;
  port_map_t                                 admit_copies;
  logic       [NUM_PORTS-1:0]                speed_row;
  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0] speed_ok_r;
  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0] speed_ok_nxt;

  assign admit_advance   = admit_valid_r && i_ready;
  assign o_pick_enable   = !admit_valid_r || admit_advance;
  assign pick_load       = o_pick_enable && i_pick_valid;
  assign admit_valid_nxt = o_pick_enable ? i_pick_valid : admit_valid_r;

  // Select the picked cell by comparing every port, so no port number reads past the last port
  always_comb begin
    pick_data = '0;
    pick_info = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_pick_port == PORT_W'(port)) begin
        pick_data = i_cell_data[port];
        pick_info = i_cell_info[port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_load) begin
      admit_port_r <= i_pick_port;
      admit_data_r <= pick_data;
      admit_info_r <= pick_info;
    end
  end

  // Admit every copy until admission control supplies the surviving map
  assign admit_copies = admit_info_r.user.port_map;

  // Check cut-through speeds against every destination
  always_comb begin
    for (int source = 0; source < NUM_PORTS; source++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        speed_ok_nxt[source][dest] = i_settings.port_speed[source] >= i_settings.port_speed[dest];
      end
    end
  end

  always_comb begin
    speed_row = '0;
    for (int source = 0; source < NUM_PORTS; source++) begin
      if (admit_port_r == PORT_W'(source)) begin
        speed_row = speed_ok_r[source];
      end
    end
  end

  assign o_valid    = admit_valid_r;
  assign o_port     = admit_port_r;
  assign o_data     = admit_data_r;
  assign o_info     = admit_info_r;
  assign o_copies   = admit_copies;
  assign o_speed_ok = (admit_copies & ~speed_row) == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_valid_r <= 1'b0;
      speed_ok_r    <= '0;
    end else begin
      admit_valid_r <= admit_valid_nxt;
      speed_ok_r    <= speed_ok_nxt;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_admit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_valid && !i_ready |=> o_valid && $stable(
      o_port
  ) && $stable(
      o_info
  ) && $stable(
      o_data
  ))
  else $error("%m: admitted cell changed before it was taken");

  a_admit_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_valid |-> int'(o_port) < NUM_PORTS)
  else $error("%m: admitted cell from port %0d, past the last port", o_port);
`endif

endmodule
