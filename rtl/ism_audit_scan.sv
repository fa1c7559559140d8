// Audit page-state scanner

module ism_audit_scan
  import ism_pkg::*;
#(
    parameter  int PAGES_PER_WORD = 32,
    localparam int WORDS          = PAGES_PER_BANK / PAGES_PER_WORD,
    localparam int WORD_W         = $clog2(WORDS),
    localparam int OFFSET_W       = $clog2(PAGES_PER_WORD)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Start one bank, or every bank from bank 0
    input logic  i_start,
    input bank_t i_start_bank,
    input logic  i_single,

    input logic [NUM_BANKS-1:0]                   i_bank_awake,
    input logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] i_bump,

    // Word reads
    output logic               o_read,
    output bank_t              o_read_bank,
    output logic  [WORD_W-1:0] o_read_word,
    input  logic               i_read_grant,

    // Pages of interest in the word read, two cycles after the grant
    input logic                      i_result_valid,
    input logic [PAGES_PER_WORD-1:0] i_result_mask,

    // Pages found, one a cycle
    output logic  o_page_valid,
    output page_t o_page,
    input  logic  i_page_ready,

    output logic             o_busy,
    output bank_t            o_bank,
    output logic  [WORD_W:0] o_granted_words,
    output logic             o_done
);

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [PAGES_PER_WORD-1:0] mask_t;
  typedef logic [BANK_COUNT_W-1:0] bank_count_t;

  typedef enum logic [1:0] {
    SCAN_IDLE = 2'd0,
    SCAN_READ = 2'd1,
    SCAN_WAIT = 2'd2,
    SCAN_EMIT = 2'd3
  } scan_state_e;

  scan_state_e state_r;
  scan_state_e state_nxt;
  bank_t       bank_r;
  bank_t       bank_nxt;
  word_t       word_r;
  word_t       word_nxt;
  logic        single_r;
  logic        single_nxt;
  mask_t       mask_r;
  mask_t       mask_nxt;

  bank_count_t word_start;
  bank_count_t bump;
  bank_count_t limit;
  mask_t       below_bump;
  logic        word_in_bank;
  logic        last_bank;
  logic        last_word;
  mask_t       lowest;
  offset_t     lowest_offset;
  // The sweep's start and this flag pass through one block each, which Verilator takes for a loop;
  // the flag depends on registered state only, and synthesis finds no loop
  /* verilator lint_off UNOPTFLAT */
  logic        done;
  /* verilator lint_on UNOPTFLAT */

  assign bump = i_bump[bank_r];
  assign word_start = bank_count_t'({word_r, offset_t'(0)});
  assign word_in_bank = i_bank_awake[bank_r] && (word_start < bump);
  assign last_bank = single_r || (bank_r == bank_t'(NUM_BANKS - 1));
  assign last_word = (word_r == word_t'(WORDS - 1));

  // Mask off pages at or above the bump pointer
  assign limit = (bump > word_start) ? bump - word_start : '0;

  always_comb begin
    for (int offset = 0; offset < PAGES_PER_WORD; offset++) begin
      below_bump[offset] = (bank_count_t'(offset) < limit);
    end
  end

  // Take the lowest page of the word first
  assign lowest = mask_r & (~mask_r + mask_t'(1));

  always_comb begin
    lowest_offset = '0;
    for (int offset = 0; offset < PAGES_PER_WORD; offset++) begin
      lowest_offset |= lowest[offset] ? offset_t'(offset) : '0;
    end
  end

  always_comb begin
    state_nxt = state_r;
    bank_nxt = bank_r;
    word_nxt = word_r;
    single_nxt = single_r;
    mask_nxt = mask_r;
    done = 1'b0;

    unique case (state_r)
      SCAN_IDLE: begin
        if (i_start) begin
          state_nxt  = SCAN_READ;
          bank_nxt   = i_start_bank;
          word_nxt   = '0;
          single_nxt = i_single;
        end
      end

      SCAN_READ: begin
        if (!word_in_bank) begin
          if (last_bank) begin
            state_nxt = SCAN_IDLE;
            done = 1'b1;
          end else begin
            bank_nxt = bank_r + bank_t'(1);
            word_nxt = '0;
          end
        end else if (i_read_grant) begin
          state_nxt = SCAN_WAIT;
        end
      end

      SCAN_WAIT: begin
        if (i_result_valid) begin
          state_nxt = SCAN_EMIT;
          mask_nxt  = i_result_mask & below_bump;
        end
      end

      SCAN_EMIT: begin
        if (mask_r == '0) begin
          state_nxt = SCAN_READ;
          if (!last_word) begin
            word_nxt = word_r + word_t'(1);
          end else if (last_bank) begin
            state_nxt = SCAN_IDLE;
            done = 1'b1;
          end else begin
            bank_nxt = bank_r + bank_t'(1);
            word_nxt = '0;
          end
        end else if (i_page_ready) begin
          mask_nxt = mask_r & ~lowest;
        end
      end

      default: begin
        state_nxt = SCAN_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= SCAN_IDLE;
      bank_r   <= '0;
      word_r   <= '0;
      single_r <= 1'b0;
      mask_r   <= '0;
    end else begin
      state_r  <= state_nxt;
      bank_r   <= bank_nxt;
      word_r   <= word_nxt;
      single_r <= single_nxt;
      mask_r   <= mask_nxt;
    end
  end

  assign o_read = (state_r == SCAN_READ) && word_in_bank;
  assign o_read_bank = bank_r;
  assign o_read_word = word_r;

  assign o_page_valid = (state_r == SCAN_EMIT) && (mask_r != '0);
  assign o_page = {bank_r, word_r, lowest_offset};

  assign o_busy = (state_r != SCAN_IDLE);
  assign o_bank = bank_r;
  assign o_done = done;

  // Words read so far in the current bank, the one in flight included
  always_comb begin
    o_granted_words = {1'b0, word_r};
    if ((state_r == SCAN_WAIT) || (state_r == SCAN_EMIT)) begin
      o_granted_words = {1'b0, word_r} + (WORD_W + 1)'(1);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_page_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_page_valid && !i_page_ready |=> o_page_valid && $stable(
      o_page
  ))
  else $error("%m: found page withdrawn before it was taken");

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_read && !i_read_grant && word_in_bank |=> o_read && $stable(
      {o_read_bank, o_read_word}
  ))
  else $error("%m: word read withdrawn before its grant");

  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_result_valid |-> state_r == SCAN_WAIT)
  else $error("%m: scan result with no read in flight");

  a_result_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_read && i_read_grant |-> ##2 i_result_valid)
  else $error("%m: scan result not two cycles after the grant");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_start |-> state_r == SCAN_IDLE)
  else $error("%m: scan started while one runs");
`endif

endmodule
