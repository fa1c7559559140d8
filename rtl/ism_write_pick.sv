// Write pipeline port pick

module ism_write_pick
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Cells from the ingress ports
    input  logic       [NUM_PORTS-1:0] i_cell_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the frame position and the cut-through bit matter to the pick
    input  cell_info_t [NUM_PORTS-1:0] i_cell_info,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [NUM_PORTS-1:0] o_cell_ready,

    // Ports held back by the later stages
    input logic [NUM_PORTS-1:0] i_writer_active,
    input logic [NUM_PORTS-1:0] i_end_armed,
    input logic [NUM_PORTS-1:0] i_hold_wait,

    // Picked port
    input  logic  i_enable,
    output logic  o_valid,
    output port_t o_port
);

  logic  [NUM_PORTS-1:0] rr_mask_r;
  logic  [NUM_PORTS-1:0] rr_mask_nxt;
  logic  [NUM_PORTS-1:0] port_wait_r;
  logic  [NUM_PORTS-1:0] port_writer_busy;
  logic  [NUM_PORTS-1:0] pick_request;
  logic  [NUM_PORTS-1:0] pick_upper;
  logic  [NUM_PORTS-1:0] pick_grant;
  logic                  pick_any;
  port_t                 pick_port;

  // Hold back a port whose ended frame waits for its chain writes, so they drain,
  // and a cut-through request while the port's last writer has not ended
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_writer_busy[port] = i_writer_active[port] && i_cell_info[port].first
          && !i_cell_info[port].last && i_cell_info[port].user.cut_through;
    end
  end

  assign pick_request = i_cell_valid & ~port_wait_r & ~port_writer_busy;
  assign pick_upper   = pick_request & rr_mask_r;
  assign pick_any     = (pick_request != '0);

  // Grant round robin
  always_comb begin
    if (pick_upper != '0) begin
      pick_grant = pick_upper & (~pick_upper + NUM_PORTS'(1));
    end else begin
      pick_grant = pick_request & (~pick_request + NUM_PORTS'(1));
    end
  end

  always_comb begin
    pick_port = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (pick_grant[port]) begin
        pick_port = pick_port | PORT_W'(port);
      end
    end
  end

  assign o_cell_ready = pick_grant & {NUM_PORTS{i_enable}};
  assign o_valid      = pick_any;
  assign o_port       = pick_port;

  always_comb begin
    rr_mask_nxt = rr_mask_r;
    if (i_enable && pick_any) begin
      rr_mask_nxt = ~((pick_grant << 1) - NUM_PORTS'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r   <= '0;
      port_wait_r <= '0;
    end else begin
      rr_mask_r   <= rr_mask_nxt;
      port_wait_r <= i_end_armed | i_hold_wait;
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

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(
      pick_grant
  ) && ((pick_grant & ~pick_request) == '0))
  else $error("%m: pick grant is not one of the requests");

  c_port_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (i_cell_valid & port_wait_r) != '0);
`endif

endmodule
