// Page allocator

module ism_alloc
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Power state
    input logic [NUM_BANKS-1:0] i_bank_awake,
    input logic [NUM_BANKS-1:0] i_bank_draining,
    input logic [NUM_BANKS-1:0] i_bank_restart,

    // Allocation
    output logic   [NUM_BANKS-1:0]                    o_alloc_available,
    output logic   [NUM_BANKS-1:0][CACHE_LEVEL_W-1:0] o_alloc_level,
    output index_t [NUM_BANKS-1:0]                    o_alloc_index,
    input  logic                                      i_alloc_valid,
    input  bank_t                                     i_alloc_bank,

    // Frees
    input  logic  [NUM_FREE_SOURCES-1:0] i_free_valid,
    input  page_t [NUM_FREE_SOURCES-1:0] i_free_page,
    output logic  [NUM_FREE_SOURCES-1:0] o_free_ready,

    // Link list port per bank
    output logic   [NUM_BANKS-1:0] o_list_valid,
    output logic   [NUM_BANKS-1:0] o_list_write,
    output logic   [NUM_BANKS-1:0] o_list_null,
    output index_t [NUM_BANKS-1:0] o_list_index,
    output page_t  [NUM_BANKS-1:0] o_list_wdata,
    input  logic   [NUM_BANKS-1:0] i_list_ready,
    input  logic   [NUM_BANKS-1:0] i_list_rvalid,
    input  page_t  [NUM_BANKS-1:0] i_list_rdata,
    input  logic   [NUM_BANKS-1:0] i_list_uncorrectable,

    // Free page counts
    output logic [   NUM_BANKS-1:0][BANK_COUNT_W-1:0] o_bank_free_count,
    output logic [PAGE_COUNT_W-1:0]                   o_free_count,
    output logic [   NUM_BANKS-1:0]                   o_bank_busy
);

  localparam int CUT_COUNT_W = 16;
  localparam int BANK_SUM_W = $clog2(NUM_BANKS + 1);

  typedef logic [NUM_FREE_SOURCES-1:0] source_mask_t;
  typedef logic [BANK_COUNT_W-1:0] bank_count_t;

  // Free source arbitration
  source_mask_t                    priority_mask_r;
  source_mask_t                    priority_mask_nxt;
  source_mask_t                    request_high;
  source_mask_t                    request_pick;
  source_mask_t                    grant;
  page_t                           grant_page;
  logic                            free_take;

  // Free stage
  logic                            stage_valid_r;
  logic                            stage_valid_nxt;
  page_t                           stage_page_r;
  page_t                           stage_page_nxt;
  logic                            stage_open;
  logic                            stage_deliver;

  // Bank signals
  logic         [   NUM_BANKS-1:0] bank_pop;
  logic         [   NUM_BANKS-1:0] bank_free_valid;
  logic         [   NUM_BANKS-1:0] bank_free_accept;
  logic         [   NUM_BANKS-1:0] bank_free_counted;
  bank_count_t  [   NUM_BANKS-1:0] bank_lost;
  logic         [   NUM_BANKS-1:0] bank_lost_pending;
  logic         [   NUM_BANKS-1:0] bank_lost_ack_r;
  logic         [   NUM_BANKS-1:0] bank_lost_ack_nxt;
  logic         [   NUM_BANKS-1:0] bank_cut;
  bank_count_t                     lost_pick;

  // Totals
  logic         [PAGE_COUNT_W-1:0] free_count_r;
  logic         [PAGE_COUNT_W-1:0] free_count_nxt;
  logic         [ CUT_COUNT_W-1:0] cut_count_r;
  logic         [ CUT_COUNT_W-1:0] cut_count_nxt;
  logic         [  BANK_SUM_W-1:0] cut_events;

  // Round robin: lowest requester above the last grant, else the lowest
  assign request_high = i_free_valid & priority_mask_r;
  assign request_pick = (request_high != '0) ? request_high : i_free_valid;
  assign grant = stage_open ? (request_pick & (~request_pick + source_mask_t'(1))) : '0;
  assign free_take = (grant != '0);
  assign o_free_ready = grant;

  always_comb begin
    grant_page = '0;
    for (int source = 0; source < NUM_FREE_SOURCES; source++) begin
      grant_page |= grant[source] ? i_free_page[source] : '0;
    end
  end

  always_comb begin
    priority_mask_nxt = priority_mask_r;
    if (free_take) begin
      priority_mask_nxt = ~((grant << 1) - source_mask_t'(1));
    end
  end

  // Hold the accepted free for one cycle, then hand it to its bank
  assign stage_deliver = stage_valid_r && bank_free_accept[page_bank(stage_page_r)];
  assign stage_open = !stage_valid_r || stage_deliver;

  always_comb begin
    stage_valid_nxt = free_take || (stage_valid_r && !stage_deliver);
    stage_page_nxt  = free_take ? grant_page : stage_page_r;
  end

  // Per-bank strobes
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_pop[bank] = i_alloc_valid && (i_alloc_bank == bank_t'(bank));
      bank_free_valid[bank] = stage_valid_r && (page_bank(stage_page_r) == bank_t'(bank));
      bank_free_counted[bank] = free_take && (page_bank(grant_page) == bank_t'(bank));
      bank_lost_pending[bank] = (bank_lost[bank] != '0);
    end
  end

  // Retire lost pages of one bank per cycle, lowest bank first
  // The pick is registered to keep it off the count adders. A bank picked again after its
  // retirement gives up whatever it holds by then, which may be nothing.
  assign bank_lost_ack_nxt = bank_lost_pending & (~bank_lost_pending + NUM_BANKS'(1));

  always_comb begin
    lost_pick = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      lost_pick |= bank_lost_ack_r[bank] ? bank_lost[bank] : '0;
    end
  end

  // Take a restart only for a bank that is shut down
  logic [NUM_BANKS-1:0] bank_restart;

  assign bank_restart = i_bank_restart & ~i_bank_awake;

  // Banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    ism_alloc_bank #(
        .BANK(bank)
    ) u_bank (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_awake             (i_bank_awake[bank]),
        .i_draining          (i_bank_draining[bank]),
        .i_restart           (bank_restart[bank]),
        .o_available         (o_alloc_available[bank]),
        .o_level             (o_alloc_level[bank]),
        .o_index             (o_alloc_index[bank]),
        .i_pop               (bank_pop[bank]),
        .i_free_valid        (bank_free_valid[bank]),
        .i_free_index        (page_index(stage_page_r)),
        .o_free_accept       (bank_free_accept[bank]),
        .i_free_counted      (bank_free_counted[bank]),
        .o_list_valid        (o_list_valid[bank]),
        .o_list_write        (o_list_write[bank]),
        .o_list_null         (o_list_null[bank]),
        .o_list_index        (o_list_index[bank]),
        .o_list_wdata        (o_list_wdata[bank]),
        .i_list_ready        (i_list_ready[bank]),
        .i_list_rvalid       (i_list_rvalid[bank]),
        .i_list_rdata        (i_list_rdata[bank]),
        .i_list_uncorrectable(i_list_uncorrectable[bank]),
        .o_free_count        (o_bank_free_count[bank]),
        .o_lost_count        (bank_lost[bank]),
        .i_lost_ack          (bank_lost_ack_r[bank]),
        .o_cut               (bank_cut[bank]),
        .o_busy              (o_bank_busy[bank])
    );
  end

  // Total free pages and list cuts
  always_comb begin
    cut_events = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cut_events += BANK_SUM_W'(bank_cut[bank]);
    end
  end

  always_comb begin
    free_count_nxt = free_count_r + PAGE_COUNT_W'(free_take) - PAGE_COUNT_W'(i_alloc_valid) -
        PAGE_COUNT_W'(lost_pick);
    cut_count_nxt = cut_count_r;
    if (cut_count_r > CUT_COUNT_W'((1 << CUT_COUNT_W) - 1) - CUT_COUNT_W'(cut_events)) begin
      cut_count_nxt = '1;
    end else begin
      cut_count_nxt = cut_count_r + CUT_COUNT_W'(cut_events);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priority_mask_r <= '0;
      stage_valid_r <= 1'b0;
      bank_lost_ack_r <= '0;
      free_count_r <= PAGE_COUNT_W'(NUM_PAGES);
      cut_count_r <= '0;
    end else begin
      priority_mask_r <= priority_mask_nxt;
      stage_valid_r <= stage_valid_nxt;
      bank_lost_ack_r <= bank_lost_ack_nxt;
      free_count_r <= free_count_nxt;
      cut_count_r <= cut_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_page_r <= stage_page_nxt;
  end

  assign o_free_count = free_count_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  logic [PAGE_COUNT_W-1:0] bank_count_sum;

  always_comb begin
    bank_count_sum = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_count_sum += PAGE_COUNT_W'(o_bank_free_count[bank]);
    end
  end

  a_one_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(
      o_free_ready & i_free_valid
  ))
  else $error("%m: more than one free accepted in a cycle");

  a_ready_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) (o_free_ready & ~i_free_valid) == '0)
  else $error("%m: free ready without a request");

  a_alloc_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_alloc_valid |-> i_bank_awake[i_alloc_bank] && !i_bank_draining[i_alloc_bank])
  else $error("%m: page allocated from bank %0d outside the allocation set", i_alloc_bank);

  a_alloc_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_alloc_valid |-> o_alloc_available[i_alloc_bank])
  else $error("%m: allocation from bank %0d, which has no page", i_alloc_bank);

  a_total_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) free_count_r == bank_count_sum)
  else
    $error("%m: total free count %0d differs from the bank sum %0d", free_count_r, bank_count_sum);

  a_total_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) free_count_r <= PAGE_COUNT_W'(NUM_PAGES))
  else $error("%m: free count above the page total");
`endif

endmodule
