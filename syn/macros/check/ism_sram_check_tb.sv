// Memory wrapper check bench

module ism_sram_check_tb;

  localparam int CYCLES = 20000;
  localparam int CHECKS = 13;

  logic              clk;
  logic [CHECKS-1:0] done;
  int                reads        [CHECKS];
  int                errors       [CHECKS];
  int                total_reads;
  int                total_errors;

  initial clk = 1'b0;

  always #1 clk = ~clk;

  // Two-port shapes: each macro shape, several rows and columns, odd depth, small arrays that fill a
  // macro, and flops
  ism_sram_1r1w_check #(
      .DEPTH(2048),
      .WIDTH(6)
  ) u_1r1w_2048x6 (
      .i_clk   (clk),
      .i_cycles(CYCLES),
      .o_reads (reads[0]),
      .o_errors(errors[0]),
      .o_done  (done[0])
  );

  ism_sram_1r1w_check #(
      .DEPTH(256),
      .WIDTH(60)
  ) u_1r1w_256x60 (
      .i_clk   (clk),
      .i_cycles(CYCLES),
      .o_reads (reads[1]),
      .o_errors(errors[1]),
      .o_done  (done[1])
  );

  ism_sram_1r1w_check #(
      .DEPTH(100),
      .WIDTH(70)
  ) u_1r1w_100x70 (
      .i_clk   (clk),
      .i_cycles(CYCLES),
      .o_reads (reads[2]),
      .o_errors(errors[2]),
      .o_done  (done[2])
  );

  ism_sram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(100)
  ) u_1r1w_64x100 (
      .i_clk   (clk),
      .i_cycles(CYCLES),
      .o_reads (reads[3]),
      .o_errors(errors[3]),
      .o_done  (done[3])
  );

  ism_sram_1r1w_check #(
      .DEPTH(32),
      .WIDTH(200)
  ) u_1r1w_32x200 (
      .i_clk   (clk),
      .i_cycles(CYCLES),
      .o_reads (reads[4]),
      .o_errors(errors[4]),
      .o_done  (done[4])
  );

  ism_sram_1r1w_check #(
      .DEPTH(32),
      .WIDTH(40)
  ) u_1r1w_32x40 (
      .i_clk   (clk),
      .i_cycles(CYCLES),
      .o_reads (reads[5]),
      .o_errors(errors[5]),
      .o_done  (done[5])
  );

  ism_sram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_1r1w_64x64 (
      .i_clk   (clk),
      .i_cycles(CYCLES),
      .o_reads (reads[6]),
      .o_errors(errors[6]),
      .o_done  (done[6])
  );

  ism_sram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_1r1w_64x32 (
      .i_clk   (clk),
      .i_cycles(CYCLES),
      .o_reads (reads[7]),
      .o_errors(errors[7]),
      .o_done  (done[7])
  );

  ism_sram_1r1w_check #(
      .DEPTH(64),
      .WIDTH(48)
  ) u_1r1w_64x48 (
      .i_clk   (clk),
      .i_cycles(CYCLES),
      .o_reads (reads[8]),
      .o_errors(errors[8]),
      .o_done  (done[8])
  );

  ism_sram_1r1w_check #(
      .DEPTH(24),
      .WIDTH(10)
  ) u_1r1w_24x10 (
      .i_clk   (clk),
      .i_cycles(CYCLES),
      .o_reads (reads[9]),
      .o_errors(errors[9]),
      .o_done  (done[9])
  );

  // Single-port shapes: one and two macro rows, flops
  ism_sram_1rw_check #(
      .DEPTH(2048),
      .WIDTH(64)
  ) u_1rw_2048x64 (
      .i_clk   (clk),
      .i_cycles(CYCLES),
      .o_reads (reads[10]),
      .o_errors(errors[10]),
      .o_done  (done[10])
  );

  ism_sram_1rw_check #(
      .DEPTH(4096),
      .WIDTH(40)
  ) u_1rw_4096x40 (
      .i_clk   (clk),
      .i_cycles(CYCLES),
      .o_reads (reads[11]),
      .o_errors(errors[11]),
      .o_done  (done[11])
  );

  ism_sram_1rw_check #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_1rw_64x32 (
      .i_clk   (clk),
      .i_cycles(CYCLES),
      .o_reads (reads[12]),
      .o_errors(errors[12]),
      .o_done  (done[12])
  );

  // Report once every check has run its cycles
  always @(posedge clk) begin
    if (&done) begin
      total_reads  = 0;
      total_errors = 0;
      for (int check = 0; check < CHECKS; check++) begin
        total_reads += reads[check];
        total_errors += errors[check];
        if (reads[check] == 0) begin
          $error("memories: check %0d compared no read", check);
          total_errors += 1;
        end
      end
      $display("memories: %0d reads compared in %0d wrappers, %0d errors", total_reads, CHECKS,
               total_errors);
      if (total_errors != 0) begin
        $fatal(1, "memories: FAIL");
      end
      $finish;
    end
  end

endmodule
