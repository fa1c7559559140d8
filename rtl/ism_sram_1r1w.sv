// Two-port SRAM wrapper, one read and one write port

module ism_sram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_read_enable,
    input  logic [ADDR_W-1:0] i_read_addr,
    output logic [ WIDTH-1:0] o_read_data,
    input  logic              i_write_enable,
    input  logic [ADDR_W-1:0] i_write_addr,
    input  logic [ WIDTH-1:0] i_write_data
);

  logic [WIDTH-1:0] mem            [2 ** ADDR_W];
  logic [WIDTH-1:0] rdata_r;
  logic             read_in_range;
  logic             write_in_range;

  // Size the array to the address range and drop writes past the depth, so that a read past it
  // stays inside the array, and synthesis removes the words never written
  if (DEPTH < 2 ** ADDR_W) begin : g_partial
    assign read_in_range  = (i_read_addr < ADDR_W'(DEPTH));
    assign write_in_range = (i_write_addr < ADDR_W'(DEPTH));
  end else begin : g_whole
    assign read_in_range  = 1'b1;
    assign write_in_range = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (i_read_enable) begin
      rdata_r <= mem[i_read_addr];
`ifndef SYNTHESIS
      // Return random data for a read of the word being written, because the macros leave it undefined
      if (i_write_enable && (i_write_addr == i_read_addr)) begin
        rdata_r <= WIDTH'({(WIDTH + 31) / 32{$urandom}});
      end
`endif
    end
    if (i_write_enable && write_in_range) begin
      mem[i_write_addr] <= i_write_data;
    end
  end

  assign o_read_data = rdata_r;

`ifndef SYNTHESIS
  // Hold off checks for the first cycles, because the controls are random until the reset reaches them
  localparam int SETTLE_CYCLES = 16;

  int settle_count;

  initial settle_count = 0;

  always @(posedge i_clk) begin
    if (settle_count < SETTLE_CYCLES) begin
      settle_count <= settle_count + 1;
    end
  end

  a_known_controls :
  assert property (@(posedge i_clk) disable iff (settle_count < SETTLE_CYCLES) !$isunknown(
      {i_read_enable, i_write_enable}
  ))
  else $error("%m: unknown memory control");

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (settle_count < SETTLE_CYCLES)
      i_read_enable |-> read_in_range)
  else $error("%m: read past the depth");

  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (settle_count < SETTLE_CYCLES)
      i_write_enable |-> write_in_range)
  else $error("%m: write past the depth");
`endif

endmodule
