// Write pipeline holding queue

module ism_write_hold
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Ended frames
    input  logic   i_end_valid,
    input  frame_t i_end_frame,
    output logic   o_room,

    // Port status
    input  logic [NUM_PORTS-1:0] i_pending_zero,
    output logic [NUM_PORTS-1:0] o_port_wait,

    // Oldest safe frame
    output logic   o_frame_valid,
    output frame_t o_frame,
    input  logic   i_frame_ready
);

  localparam int HOLD_DEPTH = 4;
  localparam int HOLD_INDEX_W = $clog2(HOLD_DEPTH);
  localparam int HOLD_COUNT_W = $clog2(HOLD_DEPTH + 1);

  typedef logic [HOLD_INDEX_W-1:0] hold_index_t;
  typedef logic [HOLD_COUNT_W-1:0] hold_count_t;

  // Read one port's bit by comparing every port, so no port number reads past the last port
  function automatic logic port_bit(logic [NUM_PORTS-1:0] bits, port_t port);
    logic value;
    value = 1'b0;
    for (int index = 0; index < NUM_PORTS; index++) begin
      if (port == PORT_W'(index)) begin
        value = bits[index];
      end
    end
    return value;
  endfunction

  // Holding queue, kept in age order
  logic        [HOLD_DEPTH-1:0] hold_valid_r;
  logic        [HOLD_DEPTH-1:0] hold_valid_nxt;
  logic        [HOLD_DEPTH-1:0] hold_safe_r;
  logic        [HOLD_DEPTH-1:0] hold_safe_nxt;
  frame_t                       hold_frame_r     [HOLD_DEPTH];
  frame_t                       hold_frame_nxt   [HOLD_DEPTH];
  hold_count_t                  hold_count_r;
  hold_count_t                  hold_count_nxt;
  logic        [HOLD_DEPTH-1:0] hold_ready;
  hold_index_t                  hold_select;
  logic                         hold_load;
  logic                         hold_insert_safe;

  // Reserve room from registered state only
  assign o_room = (hold_count_r + HOLD_COUNT_W'(i_end_valid)) < HOLD_COUNT_W'(HOLD_DEPTH);

  // A store-and-forward frame is safe once its port has no chain write outstanding
  assign hold_insert_safe = i_end_frame.cut_through || port_bit(
      i_pending_zero, i_end_frame.src_port
  );

  // Pick the oldest safe frame with no older frame from its port
  always_comb begin
    for (int entry = 0; entry < HOLD_DEPTH; entry++) begin
      hold_ready[entry] = hold_valid_r[entry] && hold_safe_r[entry];
      for (int older = 0; older < entry; older++) begin
        if (hold_valid_r[older]
            && (hold_frame_r[older].src_port == hold_frame_r[entry].src_port)) begin
          hold_ready[entry] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    hold_select = '0;
    for (int entry = HOLD_DEPTH - 1; entry >= 0; entry--) begin
      if (hold_ready[entry]) begin
        hold_select = HOLD_INDEX_W'(entry);
      end
    end
  end

  assign o_frame_valid = (hold_ready != '0);
  assign o_frame       = hold_frame_r[hold_select];
  assign hold_load     = o_frame_valid && i_frame_ready;

  always_comb begin
    hold_valid_nxt = hold_valid_r;
    hold_safe_nxt  = hold_safe_r;
    hold_frame_nxt = hold_frame_r;

    // Remove the loaded frame and close the gap
    if (hold_load) begin
      for (int entry = 0; entry < HOLD_DEPTH - 1; entry++) begin
        if (HOLD_INDEX_W'(entry) >= hold_select) begin
          hold_valid_nxt[entry] = hold_valid_r[entry+1];
          hold_safe_nxt[entry]  = hold_safe_r[entry+1];
          hold_frame_nxt[entry] = hold_frame_r[entry+1];
        end
      end
      hold_valid_nxt[HOLD_DEPTH-1] = 1'b0;
    end

    // Mark frames whose chain writes have drained
    for (int entry = 0; entry < HOLD_DEPTH; entry++) begin
      if (port_bit(i_pending_zero, hold_frame_nxt[entry].src_port)) begin
        hold_safe_nxt[entry] = 1'b1;
      end
    end

    // Append the ended frame
    hold_count_nxt = hold_count_r - HOLD_COUNT_W'(hold_load);
    if (i_end_valid) begin
      for (int entry = 0; entry < HOLD_DEPTH; entry++) begin
        if (hold_count_nxt == HOLD_COUNT_W'(entry)) begin
          hold_valid_nxt[entry] = 1'b1;
          hold_safe_nxt[entry]  = hold_insert_safe;
          hold_frame_nxt[entry] = i_end_frame;
        end
      end
      hold_count_nxt = hold_count_nxt + HOLD_COUNT_W'(1);
    end
  end

  // Hold back ports with a frame still waiting for chain writes
  always_comb begin
    o_port_wait = '0;
    for (int entry = 0; entry < HOLD_DEPTH; entry++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (hold_valid_r[entry] && !hold_safe_r[entry]
            && (hold_frame_r[entry].src_port == PORT_W'(port))) begin
          o_port_wait[port] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
      hold_safe_r  <= '0;
      hold_count_r <= '0;
    end else begin
      hold_valid_r <= hold_valid_nxt;
      hold_safe_r  <= hold_safe_nxt;
      hold_count_r <= hold_count_nxt;
    end
  end

  // Frame data fields carry no reset
  always_ff @(posedge i_clk) begin
    hold_frame_r <= hold_frame_nxt;
  end

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_hold_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (hold_count_r <= HOLD_COUNT_W'(HOLD_DEPTH)) && (HOLD_COUNT_W'($countones(
      hold_valid_r
  )) == hold_count_r))
  else $error("%m: holding queue count is wrong");

  a_hold_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_end_valid |-> (hold_count_r - HOLD_COUNT_W'(hold_load)) < HOLD_COUNT_W'(HOLD_DEPTH))
  else $error("%m: holding queue overflow");
`endif

endmodule
