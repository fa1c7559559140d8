// Link memory scrubber

module ism_link_scrub
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input setting_t                                   i_interval,
    input logic     [NUM_BANKS-1:0]                   i_bank_awake,
    input logic     [NUM_BANKS-1:0]                   i_bank_draining,
    input logic     [NUM_BANKS-1:0][BANK_COUNT_W-1:0] i_bound,

    // Read requests to the banks
    output logic   [NUM_BANKS-1:0] o_request,
    output index_t                 o_index,
    input  logic   [NUM_BANKS-1:0] i_grant,

    // One pulse per pass over every awake bank
    output logic o_pass
);

  typedef logic [BANK_COUNT_W-1:0] bound_t;

  // Position of the next read
  bank_t    bank_r;
  bank_t    bank_nxt;
  bound_t   index_r;
  bound_t   index_nxt;
  setting_t elapsed_r;
  setting_t elapsed_nxt;
  logic     request_r;
  logic     request_nxt;
  logic     pass_r;
  logic     pass_nxt;
  logic     enabled;
  logic     due;
  logic     in_range;
  logic     granted;
  logic     skip;
  logic     last_bank;
  bound_t   bound;
  logic     bank_open;

  // Read only awake banks that are not draining. The request is raised a cycle ahead, and the
  // power manager can shut a draining bank down in the next cycle, so a draining bank takes no
  // new request and drops a raised one.
  assign bank_open = i_bank_awake[bank_r] && !i_bank_draining[bank_r];

  assign enabled   = (i_interval != '0);
  assign due       = enabled && (elapsed_r >= i_interval);
  assign bound     = i_bound[bank_r];
  assign in_range  = bank_open && (index_r < bound);
  assign granted   = request_r && i_grant[bank_r];
  assign last_bank = (bank_r == BANK_W'(NUM_BANKS - 1));

  // Move to the next bank once this one has no entry left at the position
  assign skip      = due && !request_r && !in_range;

  always_comb begin
    bank_nxt    = bank_r;
    index_nxt   = index_r;
    elapsed_nxt = elapsed_r;
    pass_nxt    = 1'b0;
    if (elapsed_r != '1) begin
      elapsed_nxt = elapsed_r + SETTING_W'(1);
    end

    if (granted) begin
      index_nxt   = index_r + BANK_COUNT_W'(1);
      elapsed_nxt = SETTING_W'(1);
    end

    // Wrapping past the last bank ends a pass and takes one interval, so an empty memory does
    // not count passes every few cycles
    if (skip) begin
      index_nxt = '0;
      bank_nxt  = last_bank ? '0 : bank_r + BANK_W'(1);
      if (last_bank) begin
        pass_nxt    = 1'b1;
        elapsed_nxt = SETTING_W'(1);
      end
    end
  end

  // Request one cycle ahead, so that reads of a free bank are exactly one interval apart. Both
  // outcomes are resolved before the grant, which comes late from the bank arbiters.
  logic     next_granted;
  logic     next_held;
  setting_t elapsed_step;

  assign elapsed_step = (elapsed_r != '1) ? elapsed_r + SETTING_W'(1) : elapsed_r;
  assign next_granted = bank_open && ((index_r + BANK_COUNT_W'(1)) < bound) &&
      (SETTING_W'(1) >= i_interval);
  assign next_held = in_range && (elapsed_step >= i_interval);
  assign request_nxt = enabled && !skip && (granted ? next_granted : next_held);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r    <= '0;
      index_r   <= '0;
      elapsed_r <= '0;
      request_r <= 1'b0;
      pass_r    <= 1'b0;
    end else begin
      bank_r    <= bank_nxt;
      index_r   <= index_nxt;
      elapsed_r <= elapsed_nxt;
      request_r <= request_nxt;
      pass_r    <= pass_nxt;
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_request[bank] = request_r && (bank_r == BANK_W'(bank));
    end
  end

  assign o_index = index_r[INDEX_W-1:0];
  assign o_pass  = pass_r;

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
  // Grants only to the requested bank
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (i_grant & ~o_request) == '0)
  else $error("%m: scrubber read granted without a request");

  // A request to an open bank is within its written entries
  a_request_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      request_r && bank_open |-> in_range)
  else $error("%m: scrubber request at index %0d of bank %0d outside the written entries",
      index_r, bank_r);

  // Count the edges since reset up to the longest look-back below. The checks that look back wait
  // for it, so that none of them compares a value from before a reset.
  logic look_back_on;

`ifndef SYNTHESIS
  ism_look_back u_look_back (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (look_back_on)
  );
`else
  assign look_back_on = 1'b1;
`endif

  // No request is raised to a bank that was not open in the cycle before
  a_request_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
      request_r |-> $past(bank_open))
  else $error("%m: scrubber request to bank %0d, which was not open", bank_r);

  // Reads are at least one interval apart
  a_interval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
      request_r |-> $past(enabled) && (elapsed_r >= $past(i_interval)))
  else $error("%m: scrubber request before its interval");
  // verilog_format: on

endmodule
