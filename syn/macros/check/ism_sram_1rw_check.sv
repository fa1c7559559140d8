// Single-port wrapper check

module ism_sram_1rw_check #(
    parameter  int DEPTH  = 2048,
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
  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] write_data;
  logic [ WIDTH-1:0] read_data;
  int                cycle;

  ism_sram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_memory (
      .i_clk        (i_clk),
      .i_enable     (enable),
      .i_write      (write),
      .i_addr       (addr),
      .i_wdata      (write_data),
      .o_rdata      (read_data),
      .i_light_sleep(1'b0),
      .i_shutdown   (1'b0)
  );

  initial begin
    expected_valid_r = 1'b0;
    enable           = 1'b0;
    write            = 1'b0;
    addr             = '0;
    write_data       = '0;
    cycle            = 0;
    o_reads          = 0;
    o_errors         = 0;
    o_done           = 1'b0;
  end

  // Follow the writes and take the word each read must return
  always @(posedge i_clk) begin
    if (enable && write) begin
      reference[addr] <= write_data;
    end else if (enable) begin
      expected_r       <= reference[addr];
      expected_valid_r <= 1'b1;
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
      enable <= 1'b1;
      write  <= 1'b1;
      addr   <= ADDR_W'(cycle);
    end else begin
      enable <= ($urandom_range(3) != 0);
      write  <= ($urandom_range(2) == 0);
      addr   <= ADDR_W'($urandom_range(DEPTH - 1));
    end
    write_data <= WIDTH'({$urandom, $urandom, $urandom});
    o_done     <= (cycle >= DEPTH + i_cycles);
  end

endmodule
