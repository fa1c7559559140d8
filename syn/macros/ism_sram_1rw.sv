// Single-port SRAM wrapper on ASAP7 fakeram macros

module ism_sram_1rw #(
  parameter int DEPTH = 2048,
  parameter int WIDTH = 64,
  // Checked by the behavioural wrapper only
  parameter int WAKE_CYCLES = 1,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_enable,
  input  logic              i_write,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [ WIDTH-1:0] i_wdata,
  output logic [ WIDTH-1:0] o_rdata,
  input  logic              i_light_sleep,
  input  logic              i_shutdown
);

  localparam int FLOP_LIMIT = 4096;
  localparam int MACRO_DEPTH = 2048;
  localparam int MACRO_WIDTH = 39;
  localparam int MACRO_ADDR_W = 11;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  logic access;

  assign access = i_enable && !i_light_sleep && !i_shutdown;

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (access) begin
        if (i_write) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    logic [COLUMNS*MACRO_WIDTH-1:0]           wdata_wide;
    logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] rdata_rows;
    logic [MACRO_ADDR_W-1:0]                  macro_addr;
    logic [ROW_W-1:0]                         row;
    logic [ROW_W-1:0]                         read_row_r;

    assign wdata_wide = (COLUMNS * MACRO_WIDTH)'(i_wdata);

    // Split the address into macro row and word
    if (ROWS > 1) begin : g_rows
      assign row        = ROW_W'(i_addr >> MACRO_ADDR_W);
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
    end else begin : g_row
      assign row        = '0;
      assign macro_addr = MACRO_ADDR_W'(i_addr);
    end

    // Hold the row of the last read for the output select
    always_ff @(posedge i_clk) begin
      if (access && !i_write) begin
        read_row_r <= row;
      end
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row_macros
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_2048x39 u_macro (
          .clk    (i_clk),
          .ce_in  (access && (row == ROW_W'(row_index))),
          .we_in  (i_write),
          .addr_in(macro_addr),
          .wd_in  (wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (rdata_rows[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    if (ROWS > 1) begin : g_select
      assign o_rdata = rdata_rows[read_row_r][WIDTH-1:0];
    end else begin : g_single
      assign o_rdata = rdata_rows[0][WIDTH-1:0];
    end
  end

endmodule
