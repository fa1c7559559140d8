// Register file core-side bridge

module ism_csr_bridge
  import ism_pkg::*;
  import ism_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,

    // Request from the APB side, held stable while it is high
    input  logic  i_request,
    output logic  o_acknowledge,
    output logic  o_error,
    output word_t o_rdata,

    // Access to the registers
    output logic  o_access,
    input  logic  i_done,
    input  logic  i_error,
    input  word_t i_rdata
);

  // Synchronize the request level
  logic request;

  ism_sync #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync (
      .i_clk(i_clk),
      .i_d  (i_request),
      .o_q  (request)
  );

  // Four-phase handshake: the acknowledge rises with the response and falls once the request has
  logic  acknowledge_r;
  logic  acknowledge_nxt;
  logic  error_r;
  logic  error_nxt;
  word_t rdata_r;
  word_t rdata_nxt;
  logic  busy_r;
  logic  busy_nxt;
  logic  start;

  assign start = request && !acknowledge_r && !busy_r;

  always_comb begin
    acknowledge_nxt = acknowledge_r;
    error_nxt = error_r;
    rdata_nxt = rdata_r;
    busy_nxt = busy_r;
    if (start && !i_open) begin
      acknowledge_nxt = 1'b1;
      error_nxt = 1'b1;
    end else if (start) begin
      busy_nxt = 1'b1;
    end
    if (busy_r && i_done) begin
      busy_nxt = 1'b0;
      acknowledge_nxt = 1'b1;
      error_nxt = i_error;
      rdata_nxt = i_rdata;
    end
    if (acknowledge_r && !request) begin
      acknowledge_nxt = 1'b0;
    end
  end

  // A core reset answers any request with an error, and keeps a response already given stable
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acknowledge_r <= 1'b1;
      error_r <= acknowledge_r ? error_r : 1'b1;
      busy_r <= 1'b0;
    end else begin
      acknowledge_r <= acknowledge_nxt;
      error_r <= error_nxt;
      busy_r <= busy_nxt;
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

  a_response_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) acknowledge_r && $past(
      acknowledge_r
  ) && $past(
      i_rst_n
  ) |-> $stable(
      error_r
  ) && $stable(
      rdata_r
  ))
  else $error("%m: response changed while acknowledged");

  a_no_access_when_acknowledged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_access |-> !acknowledge_r)
  else $error("%m: access started before the handshake returned to zero");
`endif

endmodule
