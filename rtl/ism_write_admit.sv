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

    // Admission request, sent once per cell as it leaves the slot
    output logic      o_request_valid,
    output port_t     o_request_port,
    output logic      o_request_first,
    output logic      o_request_last,
    output logic      o_request_discard,
    output logic      o_request_cut_through,
    output port_map_t o_request_port_map,
    output class_t    o_request_class,
    output color_e    o_request_color,

    // Admission decision, one cycle after the request
    input logic                        i_decision_valid,
    input port_map_t                   i_decision_copies,
    input port_map_t                   i_decision_refused,
    input cell_count_t [NUM_PORTS-1:0] i_decision_ingress_cells,
    input port_map_t                   i_decision_flush_cut,
    input port_map_t                   i_decision_held,

    // Decided cell
    output logic                        o_valid,
    input  logic                        i_ready,
    output port_t                       o_port,
    output cell_data_t                  o_data,
    output cell_info_t                  o_info,
    output port_map_t                   o_copies,
    output port_map_t                   o_refused,
    output cell_count_t [NUM_PORTS-1:0] o_ingress_cells,
    output port_map_t                   o_held,
    output logic                        o_speed_ok
);

  // Admission slot
  logic                                       slot_valid_r;
  logic                                       slot_valid_nxt;
  port_t                                      slot_port_r;
  cell_data_t                                 slot_data_r;
  cell_info_t                                 slot_info_r;
  logic                                       slot_advance;
  logic                                       pick_load;
  cell_data_t                                 pick_data;
  cell_info_t                                 pick_info;

  // Speed check
  logic        [NUM_PORTS-1:0]                speed_row;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] speed_ok_r;
  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] speed_ok_nxt;
  logic                                       slot_speed_ok;

  // Decision stage
  logic                                       decide_valid_r;
  logic                                       decide_valid_nxt;
  logic                                       decide_fresh_r;
  port_t                                      decide_port_r;
  cell_data_t                                 decide_data_r;
  cell_info_t                                 decide_info_r;
  logic                                       decide_speed_ok_r;
  port_map_t                                  kept_copies_r;
  port_map_t                                  kept_refused_r;
  cell_count_t [NUM_PORTS-1:0]                kept_ingress_r;
  port_map_t                                  kept_held_r;

  assign slot_advance     = slot_valid_r && (!decide_valid_r || i_ready);
  assign o_pick_enable    = !slot_valid_r || slot_advance;
  assign pick_load        = o_pick_enable && i_pick_valid;
  assign slot_valid_nxt   = o_pick_enable ? i_pick_valid : slot_valid_r;
  assign decide_valid_nxt = slot_advance || (decide_valid_r && !i_ready);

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
      slot_port_r <= i_pick_port;
      slot_data_r <= pick_data;
      slot_info_r <= pick_info;
    end
  end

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
      if (slot_port_r == PORT_W'(source)) begin
        speed_row = speed_ok_r[source];
      end
    end
  end

  assign slot_speed_ok = (slot_info_r.user.port_map & ~speed_row) == '0;

  // Ask admission for the cell as it moves to the decision stage
  assign o_request_valid = slot_advance;
  assign o_request_port = slot_port_r;
  assign o_request_first = slot_info_r.first;
  assign o_request_last = slot_info_r.last;
  assign o_request_discard = slot_info_r.bad;
  assign o_request_cut_through = slot_info_r.user.cut_through && !slot_info_r.last && slot_speed_ok;
  assign o_request_port_map = slot_info_r.user.port_map;
  assign o_request_class = slot_info_r.user.class_id;
  assign o_request_color = slot_info_r.user.color;

  always_ff @(posedge i_clk) begin
    if (slot_advance) begin
      decide_port_r     <= slot_port_r;
      decide_data_r     <= slot_data_r;
      decide_info_r     <= slot_info_r;
      decide_speed_ok_r <= slot_speed_ok;
    end
  end

  // Keep the decision while the next stage stalls, since admission sends it only once
  always_ff @(posedge i_clk) begin
    if (decide_fresh_r) begin
      kept_copies_r  <= i_decision_copies;
      kept_refused_r <= i_decision_refused | i_decision_flush_cut;
      kept_ingress_r <= i_decision_ingress_cells;
      kept_held_r    <= i_decision_held;
    end
  end

  assign o_valid = decide_valid_r;
  assign o_port = decide_port_r;
  assign o_data = decide_data_r;
  assign o_info = decide_info_r;
  assign o_copies = decide_fresh_r ? i_decision_copies : kept_copies_r;
  // A copy cut by a flush is cut here like a refused one
  assign o_refused = decide_fresh_r ? (i_decision_refused | i_decision_flush_cut) : kept_refused_r;
  assign o_ingress_cells = decide_fresh_r ? i_decision_ingress_cells : kept_ingress_r;
  assign o_held = decide_fresh_r ? i_decision_held : kept_held_r;
  assign o_speed_ok = decide_speed_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r   <= 1'b0;
      decide_valid_r <= 1'b0;
      decide_fresh_r <= 1'b0;
      speed_ok_r     <= '0;
    end else begin
      slot_valid_r   <= slot_valid_nxt;
      decide_valid_r <= decide_valid_nxt;
      decide_fresh_r <= slot_advance;
      speed_ok_r     <= speed_ok_nxt;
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
  ) && $stable(
      o_copies
  ) && $stable(
      o_refused
  ) && $stable(
      o_held
  ))
  else $error("%m: decided cell changed before it was taken");

  a_admit_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_valid |-> int'(o_port) < NUM_PORTS)
  else $error("%m: decided cell from port %0d, past the last port", o_port);

  a_decision_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_decision_valid == decide_fresh_r)
  else $error("%m: admission decision not one cycle after its request");

  a_decision_in_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      decide_fresh_r |-> ((i_decision_copies | i_decision_refused) & ~decide_info_r.user.port_map) == '0)
  else $error("%m: decision for a port outside the cell's port map");
`endif

endmodule
