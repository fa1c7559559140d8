// Packet bank slice

module ism_bank_slice
  import ism_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_shutdown,
    input logic        i_write_wait,
    input logic [15:0] i_light_sleep_idle,

    // Cell writes, with the data already registered
    output logic       o_write_ready,
    output logic       o_write_asleep,
    input  logic       i_write_valid,
    input  page_t      i_write_page,
    input  cell_data_t i_write_data,

    // Read slot heads of every egress port, and reads entering the slots for this bank
    input  logic       [NUM_PORTS-1:0] i_read_request,
    input  index_t     [NUM_PORTS-1:0] i_read_index,
    input  read_prio_e [NUM_PORTS-1:0] i_read_prio,
    input  logic                       i_read_arrival,
    input  logic       [NUM_PORTS-1:0] i_head_load,
    input  logic       [NUM_PORTS-1:0] i_load_request,
    input  read_prio_e [NUM_PORTS-1:0] i_load_prio,
    output logic       [NUM_PORTS-1:0] o_read_grant,

    // Arbitration state, for the early grant of the read slots
    output logic                 o_read_open,
    output logic                 o_best_effort_open,
    output logic [NUM_PORTS-1:0] o_rr_mask,

    // Registered read data and the port it returns to
    output logic       [NUM_PORTS-1:0] o_data_port,
    output cell_data_t                 o_data,

    // Status
    output logic o_light_sleep,
    output logic o_access,
    output logic o_busy,
    output logic o_next_busy
);

  // Cycles from the grant to the registered data
  localparam int SLICE_READ_LATENCY = 3;

  // Sort the slot heads of this bank by priority
  function automatic logic [NUM_PORTS-1:0] requests_at(
      logic [NUM_PORTS-1:0] requests, read_prio_e [NUM_PORTS-1:0] prio, read_prio_e level);
    logic [NUM_PORTS-1:0] selected;
    for (int port = 0; port < NUM_PORTS; port++) begin
      selected[port] = requests[port] && (prio[port] == level);
    end
    return selected;
  endfunction

  logic [NUM_PORTS-1:0] first_request;
  logic [NUM_PORTS-1:0] scheduled_request;
  logic [NUM_PORTS-1:0] best_effort_request;
  logic                 write_hit;

  assign first_request       = requests_at(i_read_request, i_read_prio, READ_PRIO_FIRST);
  assign scheduled_request   = requests_at(i_read_request, i_read_prio, READ_PRIO_SCHEDULED);
  assign best_effort_request = requests_at(i_read_request, i_read_prio, READ_PRIO_BEST_EFFORT);

  // Sort the heads that the refilling slots take, for the registered write ready
  logic [NUM_PORTS-1:0] load_first_request;
  logic [NUM_PORTS-1:0] load_scheduled_request;
  logic [NUM_PORTS-1:0] load_best_effort_request;

  assign load_first_request = requests_at(i_load_request, i_load_prio, READ_PRIO_FIRST);
  assign load_scheduled_request = requests_at(i_load_request, i_load_prio, READ_PRIO_SCHEDULED);
  assign load_best_effort_request = requests_at(i_load_request, i_load_prio, READ_PRIO_BEST_EFFORT);

  assign write_hit = i_write_valid && (page_bank(i_write_page) == BANK_W'(BANK));

  // Register the power controls for the arbiter's reads and turn. Its write-ready register takes
  // the inputs as the next controls, and the macro and the light-sleep counter take them at once.
  logic shutdown_r;
  logic write_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shutdown_r   <= 1'b1;
      write_wait_r <= 1'b0;
    end else begin
      shutdown_r   <= i_shutdown;
      write_wait_r <= i_write_wait;
    end
  end

  // Arbiter
  logic   memory_enable;
  logic   memory_write;
  index_t memory_index;
  logic   light_sleep;

  ism_bank_arbiter u_arbiter (
      .i_clk                     (i_clk),
      .i_rst_n                   (i_rst_n),
      .i_shutdown                (shutdown_r),
      .i_write_wait              (write_wait_r),
      .i_next_shutdown           (i_shutdown),
      .i_next_write_wait         (i_write_wait),
      .i_keep_awake              (i_read_arrival || i_write_wait || i_shutdown),
      .i_light_sleep_idle        (i_light_sleep_idle),
      .i_first_request           (first_request),
      .i_scheduled_request       (scheduled_request),
      .i_best_effort_request     (best_effort_request),
      .i_head_load               (i_head_load),
      .i_load_first_request      (load_first_request),
      .i_load_scheduled_request  (load_scheduled_request),
      .i_load_best_effort_request(load_best_effort_request),
      .i_read_index              (i_read_index),
      .o_read_grant              (o_read_grant),
      .i_write_hit               (write_hit),
      .i_write_index             (page_index(i_write_page)),
      .o_write_ready             (o_write_ready),
      .o_write_asleep            (o_write_asleep),
      .o_memory_enable           (memory_enable),
      .o_memory_write            (memory_write),
      .o_memory_index            (memory_index),
      .o_light_sleep             (light_sleep),
      .o_read_open               (o_read_open),
      .o_best_effort_open        (o_best_effort_open),
      .o_rr_mask                 (o_rr_mask)
  );

  assign o_light_sleep = light_sleep;

  // Access the macros a cycle after the arbiter decides, from flops.
  // Reads and writes take the same extra stage, so bank order is kept.
  logic                   memory_enable_r;
  logic                   memory_write_r;
  index_t                 memory_index_r;
  logic   [NUM_PORTS-1:0] access_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      memory_enable_r <= 1'b0;
      memory_write_r  <= 1'b0;
    end else begin
      memory_enable_r <= memory_enable;
      memory_write_r  <= memory_write;
    end
  end

  always_ff @(posedge i_clk) begin
    memory_index_r <= memory_index;
    if (o_read_grant != '0) begin
      access_port_r <= o_read_grant;
    end
  end

  assign o_access = memory_enable_r;

  // Macros
  cell_data_t memory_rdata;

  ism_sram_1rw #(
      .DEPTH      (PAGES_PER_BANK),
      .WIDTH      (CELL_W),
      .WAKE_CYCLES(LIGHT_SLEEP_WAKE)
  ) u_sram (
      .i_clk        (i_clk),
      .i_enable     (memory_enable_r),
      .i_write      (memory_write_r),
      .i_addr       (memory_index_r),
      .i_wdata      (i_write_data),
      .o_rdata      (memory_rdata),
      .i_light_sleep(light_sleep),
      .i_shutdown   (i_shutdown)
  );

  // Follow each read to the macro output
  logic                 output_valid_r;
  logic [NUM_PORTS-1:0] output_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      output_valid_r <= 1'b0;
    end else begin
      output_valid_r <= memory_enable_r && !memory_write_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (memory_enable_r && !memory_write_r) begin
      output_port_r <= access_port_r;
    end
  end

  // Register the macro output at the bank, so the return routing starts from flops
  logic       [NUM_PORTS-1:0] data_port_r;
  cell_data_t                 data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_port_r <= '0;
    end else begin
      data_port_r <= output_valid_r ? output_port_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (output_valid_r) begin
      data_r <= memory_rdata;
    end
  end

  assign o_data_port = data_port_r;
  assign o_data = data_r;

  // Report slot heads and accesses still in the macro, all from flops. Data in the bank register
  // no longer needs the macro, so it does not hold the bank. A write of this cycle is left out,
  // as its page is allocated and keeps the bank from shutdown anyway.
  assign o_busy = (i_read_request != '0) || memory_enable_r || output_valid_r;

  // Give the same flag for the next cycle, which the bank unit registers. Whether a read is granted
  // is taken from the priorities and the arbiter's state rather than from the round robin.
  logic read_granted;

  assign read_granted = (o_read_open && ((first_request | scheduled_request) != '0)) ||
      (o_best_effort_open && (best_effort_request != '0));
  assign o_next_busy = (((i_read_request & ~i_head_load) | (i_load_request & i_head_load)) != '0) ||
      (write_hit && o_write_ready) || read_granted || (memory_enable_r && !memory_write_r);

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
  logic read_accept;

  assign read_accept = o_read_grant != '0;

  a_read_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      read_granted == read_accept)
  else $error("%m: bank %0d read grant %b, early flag %b", BANK, read_accept, read_granted);

  // A write issued to a ready bank is decided in that cycle
  a_write_performed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      write_hit && o_write_ready |->
          memory_enable && memory_write && (memory_index == page_index(i_write_page)))
  else $error("%m: write to a ready bank not performed");

  // The macro takes the write from the registers in the next cycle
  a_write_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      write_hit && o_write_ready |=>
          memory_enable_r && memory_write_r && (memory_index_r == $past(page_index(i_write_page))))
  else $error("%m: registered write not performed in the next cycle");

  // One access per cycle
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      $onehot0({memory_write && write_hit, o_read_grant}))
  else $error("%m: more than one access to bank %0d", BANK);

  // No access decided in light sleep or shutdown
  a_no_access_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      memory_enable |-> !light_sleep && !i_shutdown)
  else $error("%m: access to sleeping or shut-down bank %0d", BANK);

  // The macro is still awake when the registered access reaches it, and while its read data
  // is taken into the bank register
  a_registered_access_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      memory_enable_r |-> !light_sleep && !i_shutdown)
  else $error("%m: registered access to sleeping or shut-down bank %0d", BANK);

  a_output_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      output_valid_r |-> !i_shutdown)
  else $error("%m: bank %0d shut down before its read data was registered", BANK);

  // Writes never wait behind a first or scheduled read
  a_write_ready_cone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_write_ready |-> (first_request == '0) && (scheduled_request == '0))
  else $error("%m: bank %0d write ready with a priority read waiting", BANK);

  // Every granted read reaches the bank register for its own port, and nothing else does
  a_data_follows_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      read_accept |-> ##SLICE_READ_LATENCY (o_data_port == $past(o_read_grant, SLICE_READ_LATENCY)))
  else $error("%m: read of bank %0d missing from its bank register", BANK);

  // Count the edges since reset up to the longest look-back below. The checks that look back wait
  // for it, so that none of them compares a value from before a reset.
  logic look_back_on;

`ifndef SYNTHESIS
  ism_look_back #(
      .DEPTH(SLICE_READ_LATENCY)
  ) u_look_back (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (look_back_on)
  );
`else
  assign look_back_on = 1'b1;
`endif

  a_data_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
      (o_data_port != '0) |-> $past(read_accept, SLICE_READ_LATENCY))
  else $error("%m: bank %0d register holds data without a read", BANK);

  a_data_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      $onehot0(o_data_port))
  else $error("%m: bank %0d read data for several ports", BANK);

  // A read granted while the same page's write waits in the registers returns the new data
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      read_accept && memory_enable_r && memory_write_r && (memory_index_r == memory_index)
      |-> ##SLICE_READ_LATENCY (o_data == $past(i_write_data, SLICE_READ_LATENCY)))
  else $error("%m: read of bank %0d missed the write one cycle ahead of it", BANK);
  // verilog_format: on

endmodule
