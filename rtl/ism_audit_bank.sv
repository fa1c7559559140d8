// Audit page-state bank

module ism_audit_bank
  import ism_pkg::*;
#(
    parameter  int PAGES_PER_WORD = 32,
    localparam int WORDS          = PAGES_PER_BANK / PAGES_PER_WORD,
    localparam int WORD_W         = $clog2(WORDS),
    localparam int OFFSET_W       = $clog2(PAGES_PER_WORD)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_awake,

    // Allocation path
    input  logic   i_alloc_valid,
    input  index_t i_alloc_index,
    input  logic   i_alloc_epoch,
    output logic   o_alloc_refused,

    // Check path: frees, cache entries and scans share one read slot
    input  logic   i_free_valid,
    input  index_t i_free_index,
    output logic   o_free_done,
    output logic   o_free_refused,
    output logic   o_free_epoch,

    input  logic   i_entry_valid,
    input  index_t i_entry_index,
    output logic   o_entry_ready,
    output logic   o_entry_done,
    output logic   o_entry_refused,
    output index_t o_entry_index,

    input  logic              i_rebuild_read,
    input  logic [WORD_W-1:0] i_rebuild_word,
    output logic              o_rebuild_grant,
    input  logic              i_sweep_read,
    input  logic [WORD_W-1:0] i_sweep_word,
    output logic              o_sweep_grant,

    output logic                      o_scan_done,
    output logic                      o_scan_rebuild,
    output logic [PAGES_PER_WORD-1:0] o_scan_allocated,
    output logic [PAGES_PER_WORD-1:0] o_scan_epoch
);

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [PAGES_PER_WORD-1:0] mask_t;

  // Allocation word: epoch marks over allocation toggles
  typedef struct packed {
    mask_t epoch;
    mask_t toggle;
  } alloc_word_t;

  typedef enum logic [1:0] {
    CHECK_FREE = 2'd0,
    CHECK_ENTRY = 2'd1,
    CHECK_REBUILD = 2'd2,
    CHECK_SWEEP = 2'd3
  } check_kind_e;

  function automatic word_t word_of(index_t index);
    return word_t'(index >> OFFSET_W);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // The offset is the low field of the index, and the word field above it is read by word_of
  function automatic offset_t offset_of(index_t index);
    return index[OFFSET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Words written since reset or wake; the rest read as free
  logic        [WORDS-1:0] alloc_known_r;
  logic        [WORDS-1:0] alloc_known_nxt;
  logic        [WORDS-1:0] free_known_r;
  logic        [WORDS-1:0] free_known_nxt;

  // Allocation path stages
  logic                    alloc_load_valid_r;
  index_t                  alloc_load_index_r;
  logic                    alloc_load_epoch_r;
  alloc_word_t             alloc_load_old;
  mask_t                   alloc_load_free;
  logic                    alloc_load_taken;
  alloc_word_t             alloc_load_new;

  logic                    alloc_update_valid_r;
  logic                    alloc_update_write_r;
  word_t                   alloc_update_word_r;
  alloc_word_t             alloc_update_value_r;

  logic                    alloc_written_valid_r;
  word_t                   alloc_written_word_r;
  alloc_word_t             alloc_written_value_r;

  // Check path stages
  logic                    entry_valid_r;
  index_t                  entry_index_r;
  logic                    entry_grant;
  logic                    check_valid;
  check_kind_e             check_kind;
  index_t                  check_index;

  logic                    check_load_valid_r;
  check_kind_e             check_load_kind_r;
  index_t                  check_load_index_r;
  alloc_word_t             check_load_alloc;
  mask_t                   check_load_free;
  mask_t                   check_load_allocated;
  logic                    check_load_page;
  mask_t                   check_load_new;

  logic                    check_update_valid_r;
  check_kind_e             check_update_kind_r;
  index_t                  check_update_index_r;
  logic                    check_update_page_r;
  mask_t                   check_update_allocated_r;
  mask_t                   check_update_epoch_r;
  logic                    check_update_write_r;
  mask_t                   check_update_value_r;

  logic                    free_written_valid_r;
  word_t                   free_written_word_r;
  mask_t                   free_written_value_r;

  // Memory ports
  alloc_word_t             alloc_copy_data;
  alloc_word_t             check_copy_data;
  mask_t                   alloc_free_data;
  mask_t                   check_free_data;
  logic                    alloc_write;
  logic                    free_write;

  // Read slot of the check path: free, then entry, then rebuild, then sweep
  assign entry_grant = entry_valid_r && !i_free_valid;
  assign o_rebuild_grant = i_rebuild_read && !i_free_valid && !entry_valid_r && !i_alloc_valid &&
      !alloc_load_valid_r;
  assign o_sweep_grant = i_sweep_read && !i_free_valid && !entry_valid_r && !o_rebuild_grant;
  assign o_entry_ready = !entry_valid_r || entry_grant;

  always_comb begin
    check_valid = 1'b1;
    check_kind  = CHECK_FREE;
    check_index = i_free_index;
    if (i_free_valid) begin
      check_kind  = CHECK_FREE;
      check_index = i_free_index;
    end else if (entry_valid_r) begin
      check_kind  = CHECK_ENTRY;
      check_index = entry_index_r;
    end else if (o_rebuild_grant) begin
      check_kind  = CHECK_REBUILD;
      check_index = index_t'({i_rebuild_word, offset_t'(0)});
    end else if (o_sweep_grant) begin
      check_kind  = CHECK_SWEEP;
      check_index = index_t'({i_sweep_word, offset_t'(0)});
    end else begin
      check_valid = 1'b0;
    end
  end

  // Allocation toggle copies, one read by each path
  assign alloc_write = alloc_update_valid_r && alloc_update_write_r;

  ism_sram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(2 * PAGES_PER_WORD)
  ) u_alloc_copy (
      .i_clk         (i_clk),
      .i_read_enable (i_alloc_valid),
      .i_read_addr   (word_of(i_alloc_index)),
      .o_read_data   (alloc_copy_data),
      .i_write_enable(alloc_write),
      .i_write_addr  (alloc_update_word_r),
      .i_write_data  (alloc_update_value_r)
  );

  ism_sram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(2 * PAGES_PER_WORD)
  ) u_alloc_check_copy (
      .i_clk         (i_clk),
      .i_read_enable (check_valid),
      .i_read_addr   (word_of(check_index)),
      .o_read_data   (check_copy_data),
      .i_write_enable(alloc_write),
      .i_write_addr  (alloc_update_word_r),
      .i_write_data  (alloc_update_value_r)
  );

  // Free toggle copies, one read by each path
  assign free_write = check_update_valid_r && check_update_write_r;

  ism_sram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(PAGES_PER_WORD)
  ) u_free_copy (
      .i_clk         (i_clk),
      .i_read_enable (i_alloc_valid),
      .i_read_addr   (word_of(i_alloc_index)),
      .o_read_data   (alloc_free_data),
      .i_write_enable(free_write),
      .i_write_addr  (word_of(check_update_index_r)),
      .i_write_data  (check_update_value_r)
  );

  ism_sram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(PAGES_PER_WORD)
  ) u_free_check_copy (
      .i_clk         (i_clk),
      .i_read_enable (check_valid),
      .i_read_addr   (word_of(check_index)),
      .o_read_data   (check_free_data),
      .i_write_enable(free_write),
      .i_write_addr  (word_of(check_update_index_r)),
      .i_write_data  (check_update_value_r)
  );

  // Forward the two newer writes of each memory, which the read missed or met
  function automatic alloc_word_t alloc_forward(word_t word, alloc_word_t memory);
    if (alloc_update_valid_r && alloc_update_write_r && (alloc_update_word_r == word)) begin
      return alloc_update_value_r;
    end else if (alloc_written_valid_r && (alloc_written_word_r == word)) begin
      return alloc_written_value_r;
    end else if (alloc_known_r[word]) begin
      return memory;
    end
    return '0;
  endfunction

  function automatic mask_t free_forward(word_t word, mask_t memory);
    if (free_write && (word_of(check_update_index_r) == word)) begin
      return check_update_value_r;
    end else if (free_written_valid_r && (free_written_word_r == word)) begin
      return free_written_value_r;
    end else if (free_known_r[word]) begin
      return memory;
    end
    return '0;
  endfunction

  // Allocation load: refuse an allocated page, else toggle it and mark its epoch
  always_comb begin
    alloc_load_old = alloc_forward(word_of(alloc_load_index_r), alloc_copy_data);
    alloc_load_free = free_forward(word_of(alloc_load_index_r), alloc_free_data);
    alloc_load_taken = (alloc_load_old.toggle[offset_of(alloc_load_index_r)] ==
                        alloc_load_free[offset_of(alloc_load_index_r)]);
    alloc_load_new = alloc_load_old;
    alloc_load_new.toggle[offset_of(alloc_load_index_r)] =
        !alloc_load_old.toggle[offset_of(alloc_load_index_r)];
    alloc_load_new.epoch[offset_of(alloc_load_index_r)] = alloc_load_epoch_r;
  end

  // Check load: a free needs an allocated page, an entry a free one
  always_comb begin
    check_load_alloc = alloc_forward(word_of(check_load_index_r), check_copy_data);
    check_load_free = free_forward(word_of(check_load_index_r), check_free_data);
    check_load_allocated = check_load_alloc.toggle ^ check_load_free;
    check_load_page = check_load_allocated[offset_of(check_load_index_r)];
    check_load_new = check_load_free;
    check_load_new[offset_of(check_load_index_r)] = !check_load_free[offset_of(check_load_index_r)];
  end

  // Known words
  always_comb begin
    alloc_known_nxt = alloc_known_r;
    free_known_nxt  = free_known_r;
    if (alloc_write) begin
      alloc_known_nxt[alloc_update_word_r] = 1'b1;
    end
    if (free_write) begin
      free_known_nxt[word_of(check_update_index_r)] = 1'b1;
    end
    if (!i_awake) begin
      alloc_known_nxt = '0;
      free_known_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_known_r <= '0;
      free_known_r <= '0;
      entry_valid_r <= 1'b0;
      alloc_load_valid_r <= 1'b0;
      alloc_update_valid_r <= 1'b0;
      alloc_written_valid_r <= 1'b0;
      check_load_valid_r <= 1'b0;
      check_update_valid_r <= 1'b0;
      free_written_valid_r <= 1'b0;
    end else begin
      alloc_known_r <= alloc_known_nxt;
      free_known_r <= free_known_nxt;
      entry_valid_r <= (entry_valid_r && !entry_grant) || (i_entry_valid && o_entry_ready);
      alloc_load_valid_r <= i_alloc_valid;
      alloc_update_valid_r <= alloc_load_valid_r;
      alloc_written_valid_r <= alloc_write;
      check_load_valid_r <= check_valid;
      check_update_valid_r <= check_load_valid_r;
      free_written_valid_r <= free_write;
    end
  end

  // Data stages need no reset
  always_ff @(posedge i_clk) begin
    if (i_entry_valid && o_entry_ready) begin
      entry_index_r <= i_entry_index;
    end
    if (i_alloc_valid) begin
      alloc_load_index_r <= i_alloc_index;
      alloc_load_epoch_r <= i_alloc_epoch;
    end
    if (alloc_load_valid_r) begin
      alloc_update_write_r <= alloc_load_taken;
      alloc_update_word_r  <= word_of(alloc_load_index_r);
      alloc_update_value_r <= alloc_load_new;
    end
    if (alloc_write) begin
      alloc_written_word_r  <= alloc_update_word_r;
      alloc_written_value_r <= alloc_update_value_r;
    end
    if (check_valid) begin
      check_load_kind_r  <= check_kind;
      check_load_index_r <= check_index;
    end
    if (check_load_valid_r) begin
      check_update_kind_r <= check_load_kind_r;
      check_update_index_r <= check_load_index_r;
      check_update_page_r <= check_load_page;
      check_update_allocated_r <= check_load_allocated;
      check_update_epoch_r <= check_load_alloc.epoch;
      check_update_write_r <= (check_load_kind_r == CHECK_FREE) && check_load_page;
      check_update_value_r <= check_load_new;
    end
    if (free_write) begin
      free_written_word_r  <= word_of(check_update_index_r);
      free_written_value_r <= check_update_value_r;
    end
  end

  // Verdicts and scan words, two cycles after the read
  assign o_alloc_refused = alloc_update_valid_r && !alloc_update_write_r;

  assign o_free_done = check_update_valid_r && (check_update_kind_r == CHECK_FREE);
  assign o_free_refused = o_free_done && !check_update_page_r;
  assign o_free_epoch = check_update_epoch_r[offset_of(check_update_index_r)];

  assign o_entry_done = check_update_valid_r && (check_update_kind_r == CHECK_ENTRY);
  assign o_entry_refused = o_entry_done && check_update_page_r;
  assign o_entry_index = check_update_index_r;

  assign o_scan_done = check_update_valid_r && ((check_update_kind_r == CHECK_REBUILD) ||
      (check_update_kind_r == CHECK_SWEEP));
  assign o_scan_rebuild = (check_update_kind_r == CHECK_REBUILD);
  assign o_scan_allocated = check_update_allocated_r;
  assign o_scan_epoch = check_update_epoch_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_entry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      entry_valid_r && !entry_grant |=> entry_valid_r && $stable(
      entry_index_r
  ))
  else $error("%m: held cache entry lost or changed");

  a_one_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !(o_rebuild_grant && o_sweep_grant))
  else $error("%m: two scans granted in one cycle");

  a_rebuild_after_allocations :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_rebuild_grant |-> !i_alloc_valid && !alloc_load_valid_r)
  else $error("%m: rebuild read beside an allocation it cannot see");

  a_access_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (i_alloc_valid || i_free_valid || i_entry_valid) |-> i_awake)
  else $error("%m: page-state access to a sleeping bank");

  a_word_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      check_valid |-> 32'(word_of(
      check_index
  )) < WORDS)
  else $error("%m: read of a word that does not exist");

  a_known_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      check_update_valid_r |-> !$isunknown(
      check_update_page_r
  ))
  else $error("%m: unknown page state");
`endif

endmodule
