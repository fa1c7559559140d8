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

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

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
    if (i_write_enable) begin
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
`endif

endmodule
