// Register file APB slave

module ism_csr_apb
  import ism_pkg::*;
  import ism_csr_pkg::*;
(
    input logic i_pclk,
    input logic i_prst_n,

    // APB4
    input  logic           i_psel,
    input  logic           i_penable,
    input  logic           i_pwrite,
    input  address_t       i_paddr,
    input  word_t          i_pwdata,
    input  logic     [3:0] i_pstrb,
    output word_t          o_prdata,
    output logic           o_pready,
    output logic           o_pslverr,

    // Requests to the core, one level a channel, held from launch until the acknowledge; the
    // request fields are shared and held from launch until the next launch
    output logic     [CSR_CHANNELS-1:0] o_request,
    output logic                        o_write,
    output address_t                    o_address,
    output word_t                       o_wdata,
    output logic     [             3:0] o_strobe,

    // Core side, asynchronous to i_pclk
    input logic  [CSR_CHANNELS-1:0] i_acknowledge,
    input logic                     i_error,
    input word_t                    i_rdata,
    input logic                     i_open
);

  // Synchronize the acknowledges and the core state
  channels_t acknowledge;
  logic      core_open;

  ism_sync #(
      .WIDTH (CSR_CHANNELS + 1),
      .STAGES(2)
  ) u_sync (
      .i_clk(i_pclk),
      .i_d  ({i_acknowledge, i_open}),
      .o_q  ({acknowledge, core_open})
  );

  // Request state
  channels_t       request_r;
  channels_t       request_nxt;
  logic            owned_r;
  logic            owned_nxt;
  logic            channel_r;
  logic            write_r;
  address_t        address_r;
  word_t           wdata_r;
  logic      [3:0] strobe_r;

  logic            mapped;
  channels_t       channel_free;
  logic            channel_pick;
  logic            launch;
  logic            refuse;
  logic            finish;

  assign mapped = address_mapped(i_paddr);

  // Alternate between the channels, so that one returns to zero while the other carries the next
  // access. A channel is free once its request and acknowledge are both low.
  assign channel_free = ~request_r & ~acknowledge;
  assign channel_pick = !channel_free[0];

  if (CSR_CHANNELS != 2) begin : g_channel_check
    $error("the channel pick serves two channels");
  end

  // Launch a mapped access of an open core once no request is outstanding
  assign launch = i_psel && !owned_r && (request_r == '0) && (channel_free != '0) && mapped &&
      core_open;

  // Refuse at once when the address is unmapped or the core is closed
  assign refuse = i_psel && i_penable && !owned_r && (!mapped || !core_open);

  // End an owned access on its acknowledge, or with an error once the core is seen closed
  assign finish = i_psel && i_penable && owned_r && (acknowledge[channel_r] || !core_open);

  always_comb begin
    owned_nxt = owned_r;
    if (launch) begin
      owned_nxt = 1'b1;
    end else if (finish) begin
      owned_nxt = 1'b0;
    end
  end

  // Drop a request only after its acknowledge, so no request is ever retracted
  always_comb begin
    request_nxt = request_r & ~acknowledge;
    if (launch) begin
      request_nxt[channel_pick] = 1'b1;
    end
  end

  // An APB reset abandons the transfer but keeps a request the core has not answered yet, and a
  // core reset answers every request, which also clears an unknown request after power-up
  always_ff @(posedge i_pclk) begin
    if (!i_prst_n) begin
      owned_r   <= 1'b0;
      channel_r <= 1'b0;
      request_r <= request_r & ~acknowledge;
    end else begin
      owned_r   <= owned_nxt;
      request_r <= request_nxt;
      if (launch) begin
        channel_r <= channel_pick;
      end
    end
  end

  // Capture the request fields, held until the next launch
  always_ff @(posedge i_pclk) begin
    if (i_prst_n && launch) begin
      write_r   <= i_pwrite;
      address_r <= i_paddr;
      wdata_r   <= i_pwdata;
      strobe_r  <= i_pstrb;
    end
  end

  assign o_request = request_r;
  assign o_write   = write_r;
  assign o_address = address_r;
  assign o_wdata   = wdata_r;
  assign o_strobe  = strobe_r;

  // Respond with the error and read data, which the core holds until its next access ends
  assign o_pready  = i_prst_n && (refuse || finish);
  assign o_pslverr = o_pready && (refuse || !core_open || i_error);
  assign o_prdata  = (o_pready && !o_pslverr && !write_r) ? i_rdata : '0;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_pclk),
      .i_rst_n (i_prst_n),
      .o_enable(checks_on)
  );

  // Count one edge since reset, the longest look-back below. The checks that look back wait
  // for it, so that none of them compares a value from before a reset.
  logic look_back_on;

  ism_look_back u_look_back (
      .i_clk  (i_pclk),
      .i_rst_n(i_prst_n),
      .o_on   (look_back_on)
  );

  // Hold the check off in reset, which abandons a request
  a_request_held :
  assert property (@(posedge i_pclk) disable iff (!i_prst_n || !checks_on || !look_back_on) ($past(
      request_r & ~acknowledge
  ) & ~request_r) == '0)
  else $error("%m: request dropped before its acknowledge");

  a_one_request :
  assert property (@(posedge i_pclk) disable iff (!i_prst_n || !checks_on) launch |=> $onehot(
      request_r
  ))
  else $error("%m: request launched beside another");

  a_request_stable :
  assert property (@(posedge i_pclk) disable iff (!i_prst_n || !checks_on || !look_back_on)
      (request_r != '0) && $past(
      request_r != '0
  ) |-> $stable(
      address_r
  ) && $stable(
      wdata_r
  ) && $stable(
      strobe_r
  ) && $stable(
      write_r
  ))
  else $error("%m: request changed while the core may read it");

  a_ready_in_access :
  assert property (@(posedge i_pclk) disable iff (!checks_on) o_pready |-> i_psel && i_penable)
  else $error("%m: ready outside an access phase");

  a_owned_request :
  assert property (@(posedge i_pclk) disable iff (!i_prst_n || !checks_on)
      owned_r && !acknowledge[channel_r] |-> request_r[channel_r])
  else $error("%m: owned access without a request");
`endif

endmodule
