// Link error injection

module ism_link_inject
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // The reserved bits of the register word are not read
    input link_inject_t i_inject,
    /* verilator lint_on UNUSEDSIGNAL */

    // Chain write taken this cycle
    input  logic       i_chain_accept,
    input  page_t      i_chain_page,
    output link_flip_t o_chain_flip,

    // Free-list write requests and their grants
    input  logic       [NUM_BANKS-1:0] i_list_valid,
    input  logic       [NUM_BANKS-1:0] i_list_write,
    input  logic       [NUM_BANKS-1:0] i_list_null,
    input  index_t     [NUM_BANKS-1:0] i_list_index,
    input  logic       [NUM_BANKS-1:0] i_list_ready,
    output link_flip_t [NUM_BANKS-1:0] o_list_flip,

    // A corrupted codeword reached the memory in the cycle before
    input  logic [NUM_BANKS-1:0] i_written,
    output logic                 o_done
);

  logic                       taken_r;
  logic                       taken_nxt;
  logic                       armed;
  logic                       page_mode;
  link_flip_t                 flip;
  logic                       chain_hit;
  logic       [NUM_BANKS-1:0] list_hit;
  logic       [NUM_BANKS-1:0] list_pick;
  logic                       list_taken;

  // Corrupt one write per arming; the block clears ARM once that write is in the memory
  assign armed = i_inject.arm && !taken_r;
  assign page_mode = !i_inject.next_chain && !i_inject.next_push;
  assign flip = i_inject.double_error ? 2'b11 : 2'b01;

  assign chain_hit = armed && i_chain_accept &&
      (i_inject.next_chain || (page_mode && (i_inject.page == 16'(i_chain_page))));
  assign o_chain_flip = chain_hit ? flip : 2'b00;

  // Pick one list write from the requests, so the flip does not wait for the bank grants
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      list_hit[bank] = armed && !chain_hit && i_list_valid[bank] && i_list_write[bank] &&
          ((i_inject.next_push && !i_list_null[bank]) ||
           (page_mode && (i_inject.page == 16'({BANK_W'(bank), i_list_index[bank]}))));
    end
  end

  always_comb begin
    logic found;
    found = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      list_pick[bank] = list_hit[bank] && !found;
      found |= list_hit[bank];
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_list_flip[bank] = list_pick[bank] ? flip : 2'b00;
    end
  end

  assign list_taken = (list_pick & i_list_ready) != '0;

  always_comb begin
    taken_nxt = taken_r;
    if (chain_hit || list_taken) begin
      taken_nxt = 1'b1;
    end
    if (!i_inject.arm) begin
      taken_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= 1'b0;
    end else begin
      taken_r <= taken_nxt;
    end
  end

  assign o_done = (i_written != '0);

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
  // One corrupted write per arming
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      $onehot0({chain_hit, list_taken}) && $onehot0(i_written))
  else $error("%m: more than one write corrupted");

  a_armed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (chain_hit || list_taken) |-> !taken_r)
  else $error("%m: write corrupted twice for one arming");

  // A corrupted write follows a pick
  a_written_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (i_written != '0) |-> taken_r || list_taken || !i_inject.arm)
  else $error("%m: corrupted write without an injection");
  // verilog_format: on

endmodule
