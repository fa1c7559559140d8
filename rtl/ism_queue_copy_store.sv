// Copy-entry payload and next-pointer memories

module ism_queue_copy_store
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Next pointers, head fetch first
    input  logic  i_fetch_next_valid,
    input  page_t i_fetch_next_entry,
    output page_t o_fetch_next,

    input  logic  i_pool_valid,
    input  logic  i_pool_write,
    input  page_t i_pool_entry,
    input  page_t i_pool_wdata,
    output logic  o_pool_grant,
    output page_t o_pool_rdata,

    input  page_t i_link_entry,
    output logic  o_link_free,
    input  logic  i_link_valid,
    input  page_t i_link_next,

    // Payloads, head fetch first
    input  logic  i_fetch_copy_valid,
    input  page_t i_fetch_copy_entry,
    output copy_t o_fetch_copy,

    input  logic  i_fix_valid,
    input  page_t i_fix_entry,
    input  copy_t i_fix_copy,
    output logic  o_fix_grant,

    input  page_t i_store_entry,
    output logic  o_store_free,
    input  logic  i_store_valid,
    input  copy_t i_store_copy
);

  localparam int MACRO_W = BANK_W;
  localparam int NUM_MACROS = NUM_BANKS;
  localparam int ROW_W = PAGE_W - MACRO_W;
  localparam int COPY_W = $bits(copy_t);

  typedef logic [MACRO_W-1:0] macro_t;
  typedef logic [ROW_W-1:0] row_t;

  // Macro ports
  logic   [NUM_MACROS-1:0]             next_enable;
  logic   [NUM_MACROS-1:0]             next_write;
  row_t   [NUM_MACROS-1:0]             next_row;
  page_t  [NUM_MACROS-1:0]             next_wdata;
  page_t  [NUM_MACROS-1:0]             next_rdata;
  logic   [NUM_MACROS-1:0]             copy_enable;
  logic   [NUM_MACROS-1:0]             copy_write;
  row_t   [NUM_MACROS-1:0]             copy_row;
  logic   [NUM_MACROS-1:0][COPY_W-1:0] copy_wdata;
  logic   [NUM_MACROS-1:0][COPY_W-1:0] copy_rdata;

  // Read data selection
  macro_t                              fetch_next_macro_r;
  macro_t                              pool_macro_r;
  macro_t                              fetch_copy_macro_r;

  // Resolve slots by fixed priority
  assign o_pool_grant = i_pool_valid &&
      !(i_fetch_next_valid && (i_fetch_next_entry[MACRO_W-1:0] == i_pool_entry[MACRO_W-1:0]));
  assign o_link_free =
      !(i_fetch_next_valid && (i_fetch_next_entry[MACRO_W-1:0] == i_link_entry[MACRO_W-1:0])) &&
      !(i_pool_valid && (i_pool_entry[MACRO_W-1:0] == i_link_entry[MACRO_W-1:0]));
  assign o_fix_grant = i_fix_valid &&
      !(i_fetch_copy_valid && (i_fetch_copy_entry[MACRO_W-1:0] == i_fix_entry[MACRO_W-1:0]));
  assign o_store_free =
      !(i_fetch_copy_valid && (i_fetch_copy_entry[MACRO_W-1:0] == i_store_entry[MACRO_W-1:0])) &&
      !(i_fix_valid && (i_fix_entry[MACRO_W-1:0] == i_store_entry[MACRO_W-1:0]));

  // Drive each macro from the winning request
  always_comb begin
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      next_enable[macro] = 1'b0;
      next_write[macro]  = 1'b0;
      next_row[macro]    = i_link_entry[PAGE_W-1:MACRO_W];
      next_wdata[macro]  = i_link_next;
      copy_enable[macro] = 1'b0;
      copy_write[macro]  = 1'b0;
      copy_row[macro]    = i_store_entry[PAGE_W-1:MACRO_W];
      copy_wdata[macro]  = i_store_copy;

      if (i_fetch_next_valid && (i_fetch_next_entry[MACRO_W-1:0] == MACRO_W'(macro))) begin
        next_enable[macro] = 1'b1;
        next_row[macro]    = i_fetch_next_entry[PAGE_W-1:MACRO_W];
      end else if (o_pool_grant && (i_pool_entry[MACRO_W-1:0] == MACRO_W'(macro))) begin
        next_enable[macro] = 1'b1;
        next_write[macro]  = i_pool_write;
        next_row[macro]    = i_pool_entry[PAGE_W-1:MACRO_W];
        next_wdata[macro]  = i_pool_wdata;
      end else if (i_link_valid && (i_link_entry[MACRO_W-1:0] == MACRO_W'(macro))) begin
        next_enable[macro] = 1'b1;
        next_write[macro]  = 1'b1;
      end

      if (i_fetch_copy_valid && (i_fetch_copy_entry[MACRO_W-1:0] == MACRO_W'(macro))) begin
        copy_enable[macro] = 1'b1;
        copy_row[macro]    = i_fetch_copy_entry[PAGE_W-1:MACRO_W];
      end else if (o_fix_grant && (i_fix_entry[MACRO_W-1:0] == MACRO_W'(macro))) begin
        copy_enable[macro] = 1'b1;
        copy_write[macro]  = 1'b1;
        copy_row[macro]    = i_fix_entry[PAGE_W-1:MACRO_W];
        copy_wdata[macro]  = i_fix_copy;
      end else if (i_store_valid && (i_store_entry[MACRO_W-1:0] == MACRO_W'(macro))) begin
        copy_enable[macro] = 1'b1;
        copy_write[macro]  = 1'b1;
      end
    end
  end

  // Macros
  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_macro
    ism_sram_1rw #(
        .DEPTH(PAGES_PER_BANK),
        .WIDTH(PAGE_W)
    ) u_next (
        .i_clk        (i_clk),
        .i_enable     (next_enable[macro]),
        .i_write      (next_write[macro]),
        .i_addr       (next_row[macro]),
        .i_wdata      (next_wdata[macro]),
        .o_rdata      (next_rdata[macro]),
        .i_light_sleep(1'b0),
        .i_shutdown   (1'b0)
    );

    ism_sram_1rw #(
        .DEPTH(PAGES_PER_BANK),
        .WIDTH(COPY_W)
    ) u_copy (
        .i_clk        (i_clk),
        .i_enable     (copy_enable[macro]),
        .i_write      (copy_write[macro]),
        .i_addr       (copy_row[macro]),
        .i_wdata      (copy_wdata[macro]),
        .o_rdata      (copy_rdata[macro]),
        .i_light_sleep(1'b0),
        .i_shutdown   (1'b0)
    );
  end

  always_ff @(posedge i_clk) begin
    fetch_next_macro_r <= i_fetch_next_entry[MACRO_W-1:0];
    pool_macro_r       <= i_pool_entry[MACRO_W-1:0];
    fetch_copy_macro_r <= i_fetch_copy_entry[MACRO_W-1:0];
  end

  assign o_fetch_next = next_rdata[fetch_next_macro_r];
  assign o_pool_rdata = next_rdata[pool_macro_r];
  assign o_fetch_copy = copy_t'(copy_rdata[fetch_copy_macro_r]);

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_link_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_link_valid |-> o_link_free)
  else $error("%m: link write without a free next-pointer slot");

  a_store_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_store_valid |-> o_store_free)
  else $error("%m: payload write without a free slot");
`endif

endmodule
