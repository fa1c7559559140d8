// Two-port wrapper check

module ism_sram_1r1w_check #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic i_clk,
    input  int   i_cycles,
    output int   o_reads,
    output int   o_errors,
    output logic o_done
);

  logic [ WIDTH-1:0] reference        [DEPTH];
  logic [ WIDTH-1:0] expected_r;
  logic              expected_valid_r;
  logic              read_enable;
  logic [ADDR_W-1:0] read_addr;
  logic [ WIDTH-1:0] read_data;
  logic              write_enable;
  logic [ADDR_W-1:0] write_addr;
  logic [ WIDTH-1:0] write_data;
  logic [ADDR_W-1:0] next_write_addr;
  int                cycle;

  ism_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_memory (
      .i_clk         (i_clk),
      .i_read_enable (read_enable),
      .i_read_addr   (read_addr),
      .o_read_data   (read_data),
      .i_write_enable(write_enable),
      .i_write_addr  (write_addr),
      .i_write_data  (write_data)
  );

  initial begin
    expected_valid_r = 1'b0;
    read_enable      = 1'b0;
    write_enable     = 1'b0;
    read_addr        = '0;
    write_addr       = '0;
    write_data       = '0;
    cycle            = 0;
    o_reads          = 0;
    o_errors         = 0;
    o_done           = 1'b0;
  end

  // Follow the writes and take the word each read must return
  always @(posedge i_clk) begin
    if (read_enable) begin
      expected_r <= reference[read_addr];
      // A read of the word being written returns no defined value
      expected_valid_r <= !(write_enable && (write_addr == read_addr));
    end
    if (write_enable) begin
      reference[write_addr] <= write_data;
    end
  end

  // Compare the held read data, then drive the next access
  always @(negedge i_clk) begin
    if (expected_valid_r) begin
      o_reads <= o_reads + 1;
      if (read_data !== expected_r) begin
        o_errors <= o_errors + 1;
        $error("%m: cycle %0d read %h, expected %h", cycle, read_data, expected_r);
      end
    end
    cycle <= cycle + 1;

    // Fill every word first, then read and write at random
    if (cycle < DEPTH) begin
      write_enable <= 1'b1;
      write_addr   <= ADDR_W'(cycle);
      read_enable  <= 1'b0;
    end else begin
      next_write_addr = ADDR_W'($urandom_range(DEPTH - 1));
      write_enable <= ($urandom_range(1) == 1);
      write_addr <= next_write_addr;
      read_enable <= ($urandom_range(2) != 0);
      read_addr <= ($urandom_range(9) == 0) ? next_write_addr : ADDR_W'($urandom_range(DEPTH - 1));
    end
    write_data <= WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    o_done     <= (cycle >= DEPTH + i_cycles);
  end

endmodule
