// Allocator proof harness

module ism_alloc_formal
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Environment choices
    input logic   [       NUM_BANKS-1:0] i_draining,
    input logic                          i_alloc_want,
    input bank_t                         i_alloc_bank,
    input logic   [NUM_FREE_SOURCES-1:0] i_free_want,
    input page_t  [NUM_FREE_SOURCES-1:0] i_free_page,
    input logic   [       NUM_BANKS-1:0] i_list_grant,
    input logic   [       NUM_BANKS-1:0] i_chain_want,
    input index_t [       NUM_BANKS-1:0] i_chain_index,
    input page_t  [       NUM_BANKS-1:0] i_chain_next
);

  typedef logic [PAGE_COUNT_W-1:0] page_count_t;
  typedef logic [BANK_COUNT_W-1:0] bank_count_t;

  // Allocator ports
  logic   [       NUM_BANKS-1:0]                    alloc_available;
  logic   [       NUM_BANKS-1:0][CACHE_LEVEL_W-1:0] alloc_level;
  index_t [       NUM_BANKS-1:0]                    alloc_index;
  logic                                             alloc_valid;
  logic   [NUM_FREE_SOURCES-1:0]                    free_valid;
  logic   [NUM_FREE_SOURCES-1:0]                    free_ready;
  logic   [       NUM_BANKS-1:0]                    list_valid;
  logic   [       NUM_BANKS-1:0]                    list_write;
  logic   [       NUM_BANKS-1:0]                    list_null;
  index_t [       NUM_BANKS-1:0]                    list_index;
  page_t  [       NUM_BANKS-1:0]                    list_wdata;
  logic   [       NUM_BANKS-1:0]                    list_ready;
  logic   [       NUM_BANKS-1:0]                    list_rvalid;
  page_t  [       NUM_BANKS-1:0]                    list_rdata;
  logic   [       NUM_BANKS-1:0][ BANK_COUNT_W-1:0] bank_free_count;
  page_count_t                                      free_count;

  // Shadow ownership, one bit per page
  logic   [       NUM_PAGES-1:0]                    live_r;
  logic   [       NUM_PAGES-1:0]                    live_nxt;
  page_t                                            pop_page;

  // Link memory model
  page_t  [       NUM_BANKS-1:0][PAGES_PER_BANK-1:0] link_r;
  logic   [       NUM_BANKS-1:0][LINK_READ_LATENCY-1:0] read_valid_r;
  page_t  [       NUM_BANKS-1:0][LINK_READ_LATENCY-1:0] read_data_r;
  logic   [       NUM_BANKS-1:0]                    list_accept;
  logic   [       NUM_BANKS-1:0]                    chain_write;

  ism_alloc u_alloc (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_bank_awake        ('1),
      .i_bank_draining     (i_draining),
      .o_alloc_available   (alloc_available),
      .o_alloc_level       (alloc_level),
      .o_alloc_index       (alloc_index),
      .i_alloc_valid       (alloc_valid),
      .i_alloc_bank        (i_alloc_bank),
      .i_free_valid        (free_valid),
      .i_free_page         (i_free_page),
      .o_free_ready        (free_ready),
      .o_list_valid        (list_valid),
      .o_list_write        (list_write),
      .o_list_null         (list_null),
      .o_list_index        (list_index),
      .o_list_wdata        (list_wdata),
      .i_list_ready        (list_ready),
      .i_list_rvalid       (list_rvalid),
      .i_list_rdata        (list_rdata),
      .i_list_uncorrectable('0),
      .o_bank_free_count   (bank_free_count),
      .o_free_count        (free_count)
  );

  // Pop only from a bank that offers a page
  assign alloc_valid = i_alloc_want && alloc_available[i_alloc_bank];
  assign pop_page = {i_alloc_bank, alloc_index[i_alloc_bank]};

  // Free only live pages, each from one source at a time
  always_comb begin
    for (int source = 0; source < NUM_FREE_SOURCES; source++) begin
      free_valid[source] = i_free_want[source] && live_r[i_free_page[source]];
      for (int other = 0; other < source; other++) begin
        if (i_free_want[other] && i_free_page[other] == i_free_page[source]) begin
          free_valid[source] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    live_nxt = live_r;
    if (alloc_valid) begin
      live_nxt[pop_page] = 1'b1;
    end
    for (int source = 0; source < NUM_FREE_SOURCES; source++) begin
      if (free_valid[source] && free_ready[source]) begin
        live_nxt[i_free_page[source]] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= live_nxt;
    end
  end

  // Grant list accesses in any pattern, answer reads after the link latency
  assign list_ready  = list_valid & i_list_grant;
  assign list_accept = list_valid & list_ready;

  // Write the links of live pages at will, as the chain writer does
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      chain_write[bank] = i_chain_want[bank] && !list_accept[bank] &&
          live_r[{bank_t'(bank), i_chain_index[bank]}];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (list_accept[bank] && list_write[bank]) begin
        link_r[bank][list_index[bank]] <= list_null[bank] ? LINK_NULL : list_wdata[bank];
      end else if (chain_write[bank]) begin
        link_r[bank][i_chain_index[bank]] <= i_chain_next[bank];
      end
      read_data_r[bank] <= {read_data_r[bank][LINK_READ_LATENCY-2:0], link_r[bank][list_index[bank]]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        read_valid_r[bank] <= {read_valid_r[bank][LINK_READ_LATENCY-2:0],
                               list_accept[bank] && !list_write[bank]};
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      list_rvalid[bank] = read_valid_r[bank][LINK_READ_LATENCY-1];
      list_rdata[bank]  = read_data_r[bank][LINK_READ_LATENCY-1];
    end
  end

  // Live page counts, moved by the same handshakes as the shadow bits
  page_count_t                 live_count_r;
  page_count_t                 live_count_nxt;
  bank_count_t [NUM_BANKS-1:0] bank_live_r;
  bank_count_t [NUM_BANKS-1:0] bank_live_nxt;

  always_comb begin
    live_count_nxt = live_count_r + page_count_t'(alloc_valid);
    bank_live_nxt  = bank_live_r;
    if (alloc_valid) begin
      bank_live_nxt[i_alloc_bank] = bank_live_r[i_alloc_bank] + bank_count_t'(1);
    end
    for (int source = 0; source < NUM_FREE_SOURCES; source++) begin
      if (free_valid[source] && free_ready[source]) begin
        live_count_nxt = live_count_nxt - page_count_t'(1);
        bank_live_nxt[page_bank(i_free_page[source])] =
            bank_live_nxt[page_bank(i_free_page[source])] - bank_count_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_count_r <= '0;
      bank_live_r  <= '0;
    end else begin
      live_count_r <= live_count_nxt;
      bank_live_r  <= bank_live_nxt;
    end
  end

  // Checks start once a reset has been seen
  logic reset_seen_r;
  logic checks_on;

  initial reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  assign checks_on = reset_seen_r && i_rst_n;

  // Assertions
`ifdef FORMAL
  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
  end

  always_comb begin
    if (checks_on) begin
      if (alloc_valid) begin
        a_pop_not_live : assert (!live_r[pop_page]);
      end
      a_total : assert (free_count == page_count_t'(NUM_PAGES) - live_count_r);
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_check
    always_comb begin
      if (checks_on) begin
        a_bank_total :
        assert (bank_free_count[bank] == bank_count_t'(PAGES_PER_BANK) - bank_live_r[bank]);
      end
    end
  end
`endif

endmodule
