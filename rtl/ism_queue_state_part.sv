// One part of the frame state, kept in a copy per reading port

module ism_queue_state_part
  import ism_pkg::*;
#(
    parameter  int ENTRY_W     = 5,
    parameter  int LANES       = 8,
    parameter  int COPIES      = 3,
    parameter  bit TRACK       = 1'b0,
    localparam int WORD_W      = LANES * ENTRY_W,
    localparam int WORD_ADDR_W = PAGE_W - $clog2(LANES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Reads, one port a copy, and the forwarded words a cycle later
    input  logic [COPIES-1:0]                  i_read_valid,
    input  logic [COPIES-1:0][WORD_ADDR_W-1:0] i_read_addr,
    output logic [COPIES-1:0][     WORD_W-1:0] o_word,

    // Word decided by the owning port, written to every copy a cycle later
    input logic                   i_decide_valid,
    input logic [WORD_ADDR_W-1:0] i_decide_addr,
    input logic [     WORD_W-1:0] i_decide_word,

    // Macro accesses of this cycle, one bit a copy
    output logic [COPIES-1:0] o_access_read,
    output logic [COPIES-1:0] o_access_write
);

  localparam int WORDS = NUM_PAGES / LANES;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  // Write register and the word written at the last edge
  logic                                write_valid_r;
  word_addr_t                          write_addr_r;
  logic       [WORD_W-1:0]             write_word_r;
  logic       [WORD_W-1:0]             written_word_r;

  // Words written since reset, as each port read them
  logic       [COPIES-1:0]             read_written_r;

  // Forwarding flags of each reading port
  logic       [COPIES-1:0]             near_r;
  logic       [COPIES-1:0]             far_r;
  logic       [COPIES-1:0][WORD_W-1:0] read_data;

  // Register the decided word for the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= i_decide_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    write_addr_r   <= i_decide_addr;
    write_word_r   <= i_decide_word;
    written_word_r <= write_word_r;
  end

  // Read a word not written since reset as zeros, when the part tracks its words. The copies
  // power up with different contents, and a frame's init takes its base from one copy of the
  // readers' part while the other ports read their own, so every port must see the same word
  // until its first write, which copies one word into all copies.
  if (TRACK) begin : g_track
    logic [WORDS-1:0] written_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        written_r <= '0;
      end else if (write_valid_r) begin
        written_r[write_addr_r] <= 1'b1;
      end
    end

    for (genvar copy = 0; copy < COPIES; copy++) begin : g_read
      always_ff @(posedge i_clk) begin
        read_written_r[copy] <= written_r[i_read_addr[copy]];
      end
    end
  end else begin : g_untracked
    assign read_written_r = '1;
  end

  // Flag, at the read, the words that the memory does not hold yet when the data returns: the
  // word decided now and the word in the write register. A read that meets the write of its
  // word returns undefined data, so the second is needed as well.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    always_ff @(posedge i_clk) begin
      near_r[copy] <= i_decide_valid && (i_decide_addr == i_read_addr[copy]);
      far_r[copy]  <= write_valid_r && (write_addr_r == i_read_addr[copy]);
    end

    ism_sram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH(WORD_W)
    ) u_copy (
        .i_clk         (i_clk),
        .i_read_enable (i_read_valid[copy]),
        .i_read_addr   (i_read_addr[copy]),
        .o_read_data   (read_data[copy]),
        .i_write_enable(write_valid_r),
        .i_write_addr  (write_addr_r),
        .i_write_data  (write_word_r)
    );

    // Take the newest copy of the word
    always_comb begin
      if (near_r[copy]) begin
        o_word[copy] = write_word_r;
      end else if (far_r[copy]) begin
        o_word[copy] = written_word_r;
      end else if (read_written_r[copy]) begin
        o_word[copy] = read_data[copy];
      end else begin
        o_word[copy] = '0;
      end
    end

    assign o_access_read[copy]  = i_read_valid[copy];
    assign o_access_write[copy] = write_valid_r;
  end

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_check
    a_collision_forwarded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_read_valid[copy] && write_valid_r && (write_addr_r == i_read_addr[copy]) |=>
          far_r[copy] || near_r[copy])
    else $error("%m: read of copy %0d met its word's write without forwarding", copy);
  end
`endif

endmodule
