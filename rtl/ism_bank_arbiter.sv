// Packet bank arbiter and light-sleep control

module ism_bank_arbiter
  import ism_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_shutdown,
    input logic        i_write_wait,
    input logic        i_next_shutdown,
    input logic        i_next_write_wait,
    input logic        i_keep_awake,
    input logic [15:0] i_light_sleep_idle,

    // Requests steered to this bank
    input  logic   [NUM_PORTS-1:0] i_first_request,
    input  logic   [NUM_PORTS-1:0] i_scheduled_request,
    input  logic   [NUM_PORTS-1:0] i_best_effort_request,
    input  logic   [NUM_PORTS-1:0] i_head_load,
    input  logic   [NUM_PORTS-1:0] i_load_first_request,
    input  logic   [NUM_PORTS-1:0] i_load_scheduled_request,
    input  logic   [NUM_PORTS-1:0] i_load_best_effort_request,
    input  index_t [NUM_PORTS-1:0] i_read_index,
    output logic   [NUM_PORTS-1:0] o_read_grant,
    input  logic                   i_write_hit,
    input  index_t                 i_write_index,
    output logic                   o_write_ready,
    output logic                   o_write_asleep,

    // Memory controls
    output logic   o_memory_enable,
    output logic   o_memory_write,
    output index_t o_memory_index,
    output logic   o_light_sleep,

    // Arbitration state, for the read slots' early grant
    output logic                 o_read_open,
    output logic                 o_best_effort_open,
    output logic [NUM_PORTS-1:0] o_rr_mask
);

  typedef enum logic {
    TURN_WRITE,
    TURN_READ
  } turn_e;

  logic first_any;
  logic scheduled_any;
  logic best_effort_any;
  logic request_any;
  logic awake;
  logic write_go;
  logic write_turn;

  assign first_any       = (i_first_request != '0);
  assign scheduled_any   = (i_scheduled_request != '0);
  assign best_effort_any = (i_best_effort_request != '0);
  assign request_any     = first_any || scheduled_any || best_effort_any || i_write_hit;

  // Count idle cycles toward light sleep. A bank with cached free pages sleeps like any other, and
  // a write that waited for it wakes it. A read entering its slot wakes the bank at once, so the
  // exit overlaps the slot cycle.
  logic sleep;
  logic stay_awake;
  logic light_awake;
  logic light_awake_next;

  assign stay_awake = request_any || i_keep_awake;

  // Decide an access only after LIGHT_SLEEP_WAKE cycles out of light sleep, this one included. The
  // macro takes it in the next cycle, once those cycles have passed.
  ism_light_sleep #(
      .AWAKE_LEAST(LIGHT_SLEEP_WAKE)
  ) u_light_sleep (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stay_awake  (stay_awake),
      .i_idle_setting(i_light_sleep_idle),
      .o_light_sleep (sleep),
      .o_awake       (light_awake),
      .o_awake_next  (light_awake_next)
  );

  assign awake         = light_awake && !i_shutdown;
  assign o_light_sleep = sleep;

  // Writes and best-effort reads take turns. The write turn holds only for a write that waited for
  // this bank in the last cycle, as a write in this cycle may still go to another bank.
  turn_e turn_r;
  turn_e turn_nxt;

  logic  write_ready_r;
  logic  write_asleep_r;

  assign write_turn     = (turn_r == TURN_WRITE) && i_write_wait;
  assign o_write_ready  = write_ready_r;
  assign o_write_asleep = write_asleep_r;
  assign write_go       = i_write_hit && o_write_ready;

  // Pick reads round robin within the winning priority. Each port checks the ports below it
  // directly rather than through a chain, as the grants feed the slot refill and the write ready.
  function automatic logic [NUM_PORTS-1:0] lowest_one(logic [NUM_PORTS-1:0] requests);
    logic [NUM_PORTS-1:0] first;
    logic [NUM_PORTS-1:0] below;
    for (int port = 0; port < NUM_PORTS; port++) begin
      below       = (NUM_PORTS'(1) << port) - NUM_PORTS'(1);
      first[port] = requests[port] && ((requests & below) == '0);
    end
    return first;
  endfunction

  logic [NUM_PORTS-1:0] rr_mask_r;
  logic [NUM_PORTS-1:0] rr_mask_nxt;
  logic [NUM_PORTS-1:0] candidates;
  logic [NUM_PORTS-1:0] pick;
  logic                 read_allowed;

  always_comb begin
    if (first_any) begin
      candidates = i_first_request;
    end else if (scheduled_any) begin
      candidates = i_scheduled_request;
    end else begin
      candidates = i_best_effort_request;
    end
  end

  always_comb begin
    if ((candidates & rr_mask_r) != '0) begin
      pick = lowest_one(candidates & rr_mask_r);
    end else begin
      pick = lowest_one(candidates);
    end
  end

  // Decide reads without the write input, so the write choice stays off the read-grant path
  assign read_allowed = awake && (first_any || scheduled_any || !write_turn);
  assign o_read_grant = read_allowed ? pick : '0;

  always_comb begin
    rr_mask_nxt = rr_mask_r;
    if (o_read_grant != '0) begin
      rr_mask_nxt = ~(pick | (pick - NUM_PORTS'(1)));
    end
  end

  // Pass the turn to reads after a write, and keep it for writes after any read
  always_comb begin
    turn_nxt = turn_r;
    if (awake && !first_any && !scheduled_any && best_effort_any) begin
      turn_nxt = write_turn ? TURN_READ : TURN_WRITE;
    end
  end

  // Register the write ready from the next slot heads, controls and turn. It is the same function
  // of those as the ready of the present state, so it takes the same value one edge later. Each
  // port's hold on writes is found for its present head and for its refill, and the refill choice,
  // which follows the grants of every bank, selects between them last.
  logic                 next_write_turn;
  logic [NUM_PORTS-1:0] head_block;
  logic [NUM_PORTS-1:0] load_block;
  logic [NUM_PORTS-1:0] next_block;
  logic                 write_ready_nxt;
  logic                 write_asleep_nxt;

  assign next_write_turn = (turn_nxt == TURN_WRITE) && i_next_write_wait;
  assign head_block = i_first_request | i_scheduled_request |
      (next_write_turn ? '0 : i_best_effort_request);
  assign load_block = i_load_first_request | i_load_scheduled_request |
      (next_write_turn ? '0 : i_load_best_effort_request);
  assign next_block = (head_block & ~i_head_load) | (load_block & i_head_load);
  assign write_ready_nxt = !i_next_shutdown && light_awake_next && (next_block == '0);

  // Flag a bank that would be ready but for light sleep or its wake time, so the write path can
  // keep it as its choice and wait
  assign write_asleep_nxt = !i_next_shutdown && !light_awake_next && (next_block == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r      <= '0;
      turn_r         <= TURN_WRITE;
      write_ready_r  <= 1'b0;
      write_asleep_r <= 1'b0;
    end else begin
      rr_mask_r      <= rr_mask_nxt;
      turn_r         <= turn_nxt;
      write_ready_r  <= write_ready_nxt;
      write_asleep_r <= write_asleep_nxt;
    end
  end

  // Drive the memory
  index_t read_index;

  always_comb begin
    read_index = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      read_index |= pick[port] ? i_read_index[port] : '0;
    end
  end

  assign o_memory_enable    = write_go || (o_read_grant != '0);
  assign o_memory_write     = write_go;
  assign o_memory_index     = write_go ? i_write_index : read_index;

  // Export what the grant depends on besides the slot heads
  assign o_read_open        = awake;
  assign o_best_effort_open = awake && !write_turn;
  assign o_rr_mask          = rr_mask_r;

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
`ifndef SYNTHESIS
  // The registered write ready equals the function of the present state that it replaces
  logic write_ready_state;

  assign write_ready_state = awake && !first_any && !scheduled_any &&
      (!best_effort_any || write_turn);

  a_write_ready_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_write_ready == write_ready_state)
  else $error("%m: registered write ready %b, present state gives %b", o_write_ready,
              write_ready_state);

  // The same for the flag of a bank that waits only for its wake
  logic write_asleep_state;

  assign write_asleep_state = !i_shutdown && !light_awake && !first_any && !scheduled_any &&
      (!best_effort_any || write_turn);

  a_write_asleep_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_write_asleep == write_asleep_state)
  else $error("%m: registered write sleep flag %b, present state gives %b", o_write_asleep,
              write_asleep_state);
`endif

  // The write ready already leaves out every cycle with a read grant
  a_write_ready_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_write_ready |-> (o_read_grant == '0))
  else $error("%m: write ready while a read is granted");

  // One access per cycle
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      $onehot0({write_go, o_read_grant}))
  else $error("%m: more than one access in a cycle");

  // No access in light sleep, within the wake time after it or in shutdown, and light sleep left
  // after a write
  a_no_access_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_memory_enable |-> light_awake && !sleep && !i_shutdown)
  else $error("%m: access to a sleeping, waking or shut-down bank");

  a_write_wakes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      write_go |=> !sleep)
  else $error("%m: bank still in light sleep when its write reaches the memory");

  // A waiting write or an arriving read wakes the bank in one cycle
  a_keep_awake_wakes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_keep_awake |=> !sleep)
  else $error("%m: bank stayed in light sleep with a write waiting or a read arriving");

  // Strict priority for first and scheduled reads
  a_first_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      awake && first_any |-> (o_read_grant & i_first_request) != '0)
  else $error("%m: first-cell read passed over");

  a_scheduled_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      awake && !first_any && scheduled_any |-> (o_read_grant & i_scheduled_request) != '0)
  else $error("%m: scheduled read passed over");

  // Work conserving while awake, but for the write turn held for a waiting write
  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      awake && (first_any || scheduled_any || (best_effort_any && !write_turn))
      |-> o_memory_enable)
  else $error("%m: awake bank idle with a read waiting");

  // A best-effort read gets the turn after a write turn
  a_best_effort_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      awake && !first_any && !scheduled_any && best_effort_any && write_turn
      |=> (turn_r == TURN_READ))
  else $error("%m: best-effort read lost its turn");

  // A waiting write gets the turn after a best-effort read
  a_write_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      awake && !first_any && !scheduled_any && best_effort_any && !write_turn
      |=> (turn_r == TURN_WRITE))
  else $error("%m: waiting write lost its turn");
  // verilog_format: on

endmodule
