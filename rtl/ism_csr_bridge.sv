// Register file core-side bridge

module ism_csr_bridge
  import ism_pkg::*;
  import ism_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,

    // Requests from the APB side, one level a channel, with the shared fields held meanwhile
    input  channels_t i_request,
    output channels_t o_acknowledge,
    output logic      o_error,
    output word_t     o_rdata,

    // Access to the registers
    output logic  o_access,
    input  logic  i_done,
    input  logic  i_error,
    input  word_t i_rdata
);

  // Synchronize the request levels
  channels_t request;

  ism_sync #(
      .WIDTH (CSR_CHANNELS),
      .STAGES(2)
  ) u_sync (
      .i_clk(i_clk),
      .i_d  (i_request),
      .o_q  (request)
  );

  // Four-phase handshake on each channel: the acknowledge rises with the response and falls once
  // the request has. The response is held until the next access ends.
  channels_t acknowledge_r;
  channels_t acknowledge_nxt;
  logic      error_r;
  logic      error_nxt;
  word_t     rdata_r;
  word_t     rdata_nxt;
  logic      busy_r;
  logic      busy_nxt;
  logic      channel_r;
  logic      channel_nxt;
  channels_t pending;
  logic      start;
  logic      start_channel;

  // Take the one channel with a request that has no acknowledge yet
  assign pending = request & ~acknowledge_r;
  assign start = (pending != '0) && !busy_r;
  assign start_channel = !pending[0];

  if (CSR_CHANNELS != 2) begin : g_channel_check
    $error("the channel pick serves two channels");
  end

  always_comb begin
    acknowledge_nxt = acknowledge_r & request;
    error_nxt = error_r;
    rdata_nxt = rdata_r;
    busy_nxt = busy_r;
    channel_nxt = channel_r;
    if (start && !i_open) begin
      acknowledge_nxt[start_channel] = 1'b1;
      error_nxt = 1'b1;
    end else if (start) begin
      busy_nxt = 1'b1;
      channel_nxt = start_channel;
    end
    if (busy_r && i_done) begin
      busy_nxt = 1'b0;
      acknowledge_nxt[channel_r] = 1'b1;
      error_nxt = i_error;
      rdata_nxt = i_rdata;
    end
  end

  // A core reset answers every request with an error, and keeps a response already given stable
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acknowledge_r <= '1;
      error_r <= (pending != '0) ? 1'b1 : error_r;
      busy_r <= 1'b0;
      channel_r <= 1'b0;
    end else begin
      acknowledge_r <= acknowledge_nxt;
      error_r <= error_nxt;
      busy_r <= busy_nxt;
      channel_r <= channel_nxt;
    end
  end

  // Read data is held with the response and needs no reset
  always_ff @(posedge i_clk) begin
    rdata_r <= rdata_nxt;
  end

  assign o_access = start && i_open;
  assign o_acknowledge = acknowledge_r;
  assign o_error = error_r;
  assign o_rdata = rdata_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_done_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_done |-> busy_r)
  else $error("%m: register response without an access");

  a_one_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(pending))
  else $error("%m: requests pending on both channels");

  a_response_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !(busy_r && i_done) && !(start && !i_open) |=> $stable(
      error_r
  ) && $stable(
      rdata_r
  ))
  else $error("%m: response changed before the next access ended");

  a_no_access_when_acknowledged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_access |-> !acknowledge_r[start_channel])
  else $error("%m: access started before the handshake returned to zero");
`endif

endmodule
