// Link memory with SECDED

module ism_link
  import ism_pkg::*;
  import ism_csr_pkg::event_count_t;
#(
    parameter int CHAIN_QUEUE_DEPTH = 4,
    parameter int CHAIN_ORDER_DEPTH = 16
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic         [NUM_BANKS-1:0] i_bank_on,
    input logic         [NUM_BANKS-1:0] i_bank_awake,
    input logic         [NUM_BANKS-1:0] i_bank_draining,
    input logic         [          7:0] i_reclaim_share,
    input logic         [         15:0] i_light_sleep_idle,
    input setting_t                     i_scrub_interval,
    input link_inject_t                 i_inject,

    // Bump pointers of the allocator, which bound the scrubber
    input logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] i_bump,

    // Chain writes from the write pipeline
    input  logic                  i_chain_valid,
    input  page_t                 i_chain_page,
    input  page_t                 i_chain_next,
    input  port_t                 i_chain_tag,
    output logic  [NUM_BANKS-1:0] o_chain_ready,
    output logic                  o_chain_done,
    output port_t                 o_chain_done_tag,

    // Walker reads
    input  logic  [NUM_PORTS-1:0] i_walk_valid,
    input  page_t [NUM_PORTS-1:0] i_walk_page,
    input  logic  [NUM_PORTS-1:0] i_walk_scheduled,
    output logic  [NUM_PORTS-1:0] o_walk_ready,
    output logic  [NUM_PORTS-1:0] o_walk_rvalid,
    output page_t [NUM_PORTS-1:0] o_walk_next,
    output logic  [NUM_PORTS-1:0] o_walk_uncorrectable,

    // Free-list port per bank
    input  logic   [NUM_BANKS-1:0] i_list_valid,
    input  logic   [NUM_BANKS-1:0] i_list_write,
    input  logic   [NUM_BANKS-1:0] i_list_null,
    input  index_t [NUM_BANKS-1:0] i_list_index,
    input  page_t  [NUM_BANKS-1:0] i_list_wdata,
    output logic   [NUM_BANKS-1:0] o_list_ready,
    output logic   [NUM_BANKS-1:0] o_list_rvalid,
    output page_t  [NUM_BANKS-1:0] o_list_rdata,
    output logic   [NUM_BANKS-1:0] o_list_uncorrectable,

    // Reclaim reads
    input  logic  i_reclaim_valid,
    input  page_t i_reclaim_page,
    input  logic  i_reclaim_busy,
    output logic  o_reclaim_ready,
    output logic  o_reclaim_rvalid,
    output page_t o_reclaim_next,
    output logic  o_reclaim_uncorrectable,

    // Status
    output logic          [NUM_BANKS-1:0] o_access_valid,
    output link_kind_e    [NUM_BANKS-1:0] o_access_kind,
    output event_count_t                  o_corrected,
    output event_count_t                  o_uncorrectable,
    output logic                          o_error_valid,
    output link_capture_t                 o_error_capture,
    output logic                          o_scrub_pass,
    output logic                          o_scrub_uncorrectable,
    output logic                          o_inject_done,
    output logic          [NUM_BANKS-1:0] o_light_sleep,
    output logic          [NUM_BANKS-1:0] o_bank_busy
);

  localparam int BANK_PENDING_W = $clog2(CHAIN_QUEUE_DEPTH + 1);
  localparam int ORDER_PTR_W = $clog2(CHAIN_ORDER_DEPTH);
  localparam int ORDER_COUNT_W = $clog2(CHAIN_ORDER_DEPTH + 1);
  localparam int SHARE_W = 8;

  typedef logic [BANK_PENDING_W-1:0] bank_pending_t;
  typedef logic [ORDER_PTR_W-1:0] order_ptr_t;

  typedef struct packed {
    bank_t bank;
    port_t tag;
  } order_entry_t;

  // Walker slots, one request each, as a walker has one link read in flight
  logic   [NUM_PORTS-1:0]                walk_slot_valid_r;
  logic   [NUM_PORTS-1:0]                walk_slot_valid_nxt;
  page_t  [NUM_PORTS-1:0]                walk_slot_page_r;
  logic   [NUM_PORTS-1:0]                walk_slot_scheduled_r;
  logic   [NUM_PORTS-1:0]                walk_take;
  logic   [NUM_PORTS-1:0]                walk_served;
  logic   [NUM_BANKS-1:0][NUM_PORTS-1:0] walk_request;
  index_t [NUM_PORTS-1:0]                walk_index;
  logic   [NUM_BANKS-1:0][NUM_PORTS-1:0] walk_grant;

  assign o_walk_ready = ~walk_slot_valid_r;
  assign walk_take    = i_walk_valid & o_walk_ready;

  always_comb begin
    walk_served = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      walk_served |= walk_grant[bank];
    end
    walk_slot_valid_nxt = (walk_slot_valid_r & ~walk_served) | walk_take;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_slot_valid_r <= '0;
    end else begin
      walk_slot_valid_r <= walk_slot_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (walk_take[port]) begin
        walk_slot_page_r[port]      <= i_walk_page[port];
        walk_slot_scheduled_r[port] <= i_walk_scheduled[port];
      end
    end
  end

  // Reclaim slot, two entries with the head in entry 0, as reclaim can read every cycle
  page_t [1:0] reclaim_slot_page_r;
  page_t [1:0] reclaim_slot_page_nxt;
  logic  [1:0] reclaim_count_r;
  logic  [1:0] reclaim_count_nxt;
  logic        reclaim_head_valid;
  logic        reclaim_take;
  logic        reclaim_served;

  assign o_reclaim_ready    = (reclaim_count_r != 2'd2);
  assign reclaim_take       = i_reclaim_valid && o_reclaim_ready;
  assign reclaim_head_valid = (reclaim_count_r != '0);

  always_comb begin
    reclaim_slot_page_nxt = reclaim_slot_page_r;
    reclaim_count_nxt     = reclaim_count_r;
    if (reclaim_served) begin
      reclaim_slot_page_nxt[0] = reclaim_slot_page_r[1];
      reclaim_count_nxt        = reclaim_count_r - 2'd1;
    end
    if (reclaim_take) begin
      reclaim_slot_page_nxt[reclaim_count_nxt[0]] = i_reclaim_page;
      reclaim_count_nxt                           = reclaim_count_nxt + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reclaim_count_r <= '0;
    end else begin
      reclaim_count_r <= reclaim_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    reclaim_slot_page_r <= reclaim_slot_page_nxt;
  end

  // Steer slotted requests to banks
  logic  [NUM_BANKS-1:0] reclaim_request;
  logic  [NUM_BANKS-1:0] reclaim_grant;
  logic  [NUM_BANKS-1:0] reclaim_slot_busy;
  logic  [NUM_BANKS-1:0] bank_wake;
  logic  [NUM_BANKS-1:0] chain_push;
  logic  [NUM_BANKS-1:0] chain_write;
  logic                  chain_accept;
  bank_t                 chain_bank;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      walk_index[port] = page_index(walk_slot_page_r[port]);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        walk_request[bank][port] = walk_slot_valid_r[port] &&
            (page_bank(walk_slot_page_r[port]) == BANK_W'(bank));
      end
      reclaim_request[bank] = reclaim_head_valid &&
          (page_bank(reclaim_slot_page_r[0]) == BANK_W'(bank));
      reclaim_slot_busy[bank] = reclaim_request[bank] ||
          ((reclaim_count_r == 2'd2) && (page_bank(reclaim_slot_page_r[1]) == BANK_W'(bank)));
    end
  end

  assign reclaim_served = (reclaim_grant != '0);

  // Wake a bank in light sleep from a request on its way into a slot, so that the bank is awake
  // when the slot presents the request a cycle later
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_wake[bank] = i_reclaim_valid && (page_bank(i_reclaim_page) == BANK_W'(bank));
      for (int port = 0; port < NUM_PORTS; port++) begin
        bank_wake[bank] |= i_walk_valid[port] && (page_bank(i_walk_page[port]) == BANK_W'(bank));
      end
    end
  end

  // Give reclaim its share after a run of waiting cycles of its slot head
  logic [SHARE_W-1:0] reclaim_wait_r;
  logic [SHARE_W-1:0] reclaim_wait_nxt;
  logic               reclaim_boost;

  always_comb begin
    reclaim_wait_nxt = '0;
    if (reclaim_head_valid && !reclaim_served && (reclaim_wait_r != '1)) begin
      reclaim_wait_nxt = reclaim_wait_r + SHARE_W'(1);
    end else if (reclaim_head_valid && !reclaim_served) begin
      reclaim_wait_nxt = reclaim_wait_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reclaim_wait_r <= '0;
    end else begin
      reclaim_wait_r <= reclaim_wait_nxt;
    end
  end

  // A share of 0 acts as 1
  assign reclaim_boost = ({1'b0, reclaim_wait_r} + (SHARE_W + 1)'(1)) >= {1'b0, i_reclaim_share};

  // Encode the chain write once for every bank
  logic [ ECC_W-1:0] chain_check;
  logic [LINK_W-1:0] chain_code;

  ism_secded_encode #(
      .DATA_W(PAGE_W)
  ) u_chain_encode (
      .i_data (i_chain_next),
      .o_check(chain_check)
  );

  assign chain_bank   = page_bank(i_chain_page);
  assign chain_accept = i_chain_valid && o_chain_ready[chain_bank];

  // Error injection
  link_flip_t                 chain_flip;
  link_flip_t [NUM_BANKS-1:0] list_flip;
  logic       [NUM_BANKS-1:0] inject_written;

  ism_link_inject u_inject (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_inject      (i_inject),
      .i_chain_accept(chain_accept),
      .i_chain_page  (i_chain_page),
      .o_chain_flip  (chain_flip),
      .i_list_valid  (i_list_valid),
      .i_list_write  (i_list_write),
      .i_list_null   (i_list_null),
      .i_list_index  (i_list_index),
      .i_list_ready  (o_list_ready),
      .o_list_flip   (list_flip),
      .i_written     (inject_written),
      .o_done        (o_inject_done)
  );

  assign chain_code = {chain_check, i_chain_next} ^ LINK_W'(chain_flip);

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      chain_push[bank] = chain_accept && (chain_bank == BANK_W'(bank));
    end
  end

  // Scrubber
  logic   [NUM_BANKS-1:0] scrub_request;
  index_t                 scrub_index;
  logic   [NUM_BANKS-1:0] scrub_grant;

  ism_link_scrub u_scrub (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_interval     (i_scrub_interval),
      .i_bank_awake   (i_bank_awake),
      .i_bank_draining(i_bank_draining),
      .i_bound        (i_bump),
      .o_request      (scrub_request),
      .o_index        (scrub_index),
      .i_grant        (scrub_grant),
      .o_pass         (o_scrub_pass)
  );

  // Banks
  logic   [NUM_BANKS-1:0]                response_valid;
  logic   [NUM_BANKS-1:0][NUM_PORTS-1:0] response_walk;
  logic   [NUM_BANKS-1:0]                response_list;
  logic   [NUM_BANKS-1:0]                response_reclaim;
  logic   [NUM_BANKS-1:0]                response_scrub;
  index_t [NUM_BANKS-1:0]                response_index;
  page_t  [NUM_BANKS-1:0]                response_next;
  logic   [NUM_BANKS-1:0]                response_corrected;
  logic   [NUM_BANKS-1:0]                response_uncorrectable;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    ism_link_bank #(
        .CHAIN_QUEUE_DEPTH(CHAIN_QUEUE_DEPTH)
    ) u_bank (
        .i_clk                   (i_clk),
        .i_rst_n                 (i_rst_n),
        .i_bank_on               (i_bank_on[bank]),
        .i_bank_awake            (i_bank_awake[bank]),
        .i_light_sleep_idle      (i_light_sleep_idle),
        .i_chain_push            (chain_push[bank]),
        .i_chain_index           (page_index(i_chain_page)),
        .i_chain_code            (chain_code),
        .i_chain_inject          (chain_flip != '0),
        .o_chain_write           (chain_write[bank]),
        .i_walk_request          (walk_request[bank]),
        .i_walk_index            (walk_index),
        .i_walk_scheduled        (walk_slot_scheduled_r),
        .o_walk_grant            (walk_grant[bank]),
        .i_list_valid            (i_list_valid[bank]),
        .i_list_write            (i_list_write[bank]),
        .i_list_null             (i_list_null[bank]),
        .i_list_index            (i_list_index[bank]),
        .i_list_wdata            (i_list_wdata[bank]),
        .i_list_flip             (list_flip[bank]),
        .o_list_ready            (o_list_ready[bank]),
        .i_reclaim_request       (reclaim_request[bank]),
        .i_reclaim_index         (page_index(reclaim_slot_page_r[0])),
        .i_reclaim_boost         (reclaim_boost),
        .o_reclaim_grant         (reclaim_grant[bank]),
        .i_wake                  (bank_wake[bank]),
        .i_slot_busy             (reclaim_slot_busy[bank]),
        .i_scrub_request         (scrub_request[bank]),
        .i_scrub_index           (scrub_index),
        .o_scrub_grant           (scrub_grant[bank]),
        .o_response_valid        (response_valid[bank]),
        .o_response_walk         (response_walk[bank]),
        .o_response_list         (response_list[bank]),
        .o_response_reclaim      (response_reclaim[bank]),
        .o_response_scrub        (response_scrub[bank]),
        .o_response_index        (response_index[bank]),
        .o_response_next         (response_next[bank]),
        .o_response_corrected    (response_corrected[bank]),
        .o_response_uncorrectable(response_uncorrectable[bank]),
        .o_access_valid          (o_access_valid[bank]),
        .o_access_kind           (o_access_kind[bank]),
        .o_inject_written        (inject_written[bank]),
        .o_light_sleep           (o_light_sleep[bank]),
        .o_busy                  (o_bank_busy[bank])
    );
  end

  // Chain write order across banks
  order_entry_t  [CHAIN_ORDER_DEPTH-1:0] order_entry_r;
  order_ptr_t                            order_head_r;
  order_ptr_t                            order_head_nxt;
  order_ptr_t                            order_tail_r;
  order_ptr_t                            order_tail_nxt;
  logic          [    ORDER_COUNT_W-1:0] order_count_r;
  logic          [    ORDER_COUNT_W-1:0] order_count_nxt;
  order_entry_t                          order_head;
  bank_pending_t [        NUM_BANKS-1:0] outstanding_r;
  bank_pending_t [        NUM_BANKS-1:0] outstanding_nxt;
  bank_pending_t [        NUM_BANKS-1:0] written_r;
  bank_pending_t [        NUM_BANKS-1:0] written_nxt;
  logic                                  done;

  assign order_head = order_entry_r[order_head_r];
  assign done       = (order_count_r != '0) && (written_r[order_head.bank] != '0);

  always_comb begin
    order_head_nxt  = order_head_r;
    order_tail_nxt  = order_tail_r;
    order_count_nxt = order_count_r;
    if (chain_accept) begin
      order_tail_nxt = order_tail_r + ORDER_PTR_W'(1);
    end
    if (done) begin
      order_head_nxt = order_head_r + ORDER_PTR_W'(1);
    end
    if (chain_accept && !done) begin
      order_count_nxt = order_count_r + ORDER_COUNT_W'(1);
    end else if (!chain_accept && done) begin
      order_count_nxt = order_count_r - ORDER_COUNT_W'(1);
    end
  end

  // Count queued and written chain writes per bank
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      outstanding_nxt[bank] = outstanding_r[bank];
      written_nxt[bank]     = written_r[bank];
      if (chain_push[bank]) begin
        outstanding_nxt[bank] = outstanding_nxt[bank] + BANK_PENDING_W'(1);
      end
      if (chain_write[bank]) begin
        written_nxt[bank] = written_nxt[bank] + BANK_PENDING_W'(1);
      end
      if (done && (order_head.bank == BANK_W'(bank))) begin
        outstanding_nxt[bank] = outstanding_nxt[bank] - BANK_PENDING_W'(1);
        written_nxt[bank]     = written_nxt[bank] - BANK_PENDING_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_head_r  <= '0;
      order_tail_r  <= '0;
      order_count_r <= '0;
      outstanding_r <= '0;
      written_r     <= '0;
    end else begin
      order_head_r  <= order_head_nxt;
      order_tail_r  <= order_tail_nxt;
      order_count_r <= order_count_nxt;
      outstanding_r <= outstanding_nxt;
      written_r     <= written_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (chain_accept) begin
      order_entry_r[order_tail_r] <= '{bank: chain_bank, tag: i_chain_tag};
    end
  end

  // Form the chain-write ready from registers, with the bank power of the cycle before. A bank
  // with a page in a frame is never shut down, so a chain write never meets a stale ready. A
  // waking bank is not ready.
  logic [NUM_BANKS-1:0] bank_awake_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_awake_r <= '0;
    end else begin
      bank_awake_r <= i_bank_awake;
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_chain_ready[bank] = bank_awake_r[bank] &&
          (outstanding_r[bank] != BANK_PENDING_W'(CHAIN_QUEUE_DEPTH)) &&
          (order_count_r != ORDER_COUNT_W'(CHAIN_ORDER_DEPTH));
    end
  end

  assign o_chain_done     = done;
  assign o_chain_done_tag = order_head.tag;

  // Route read data to the requesters
  logic  [NUM_PORTS-1:0] walk_rvalid_nxt;
  page_t [NUM_PORTS-1:0] walk_next_nxt;
  logic  [NUM_PORTS-1:0] walk_uncorrectable_nxt;
  logic                  reclaim_rvalid_nxt;
  page_t                 reclaim_next_nxt;
  logic                  reclaim_uncorrectable_nxt;

  always_comb begin
    walk_rvalid_nxt           = '0;
    walk_next_nxt             = '0;
    walk_uncorrectable_nxt    = '0;
    reclaim_rvalid_nxt        = 1'b0;
    reclaim_next_nxt          = '0;
    reclaim_uncorrectable_nxt = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (response_walk[bank][port]) begin
          walk_rvalid_nxt[port] = 1'b1;
          walk_next_nxt[port] |= response_next[bank];
          walk_uncorrectable_nxt[port] |= response_uncorrectable[bank];
        end
      end
      if (response_reclaim[bank]) begin
        reclaim_rvalid_nxt = 1'b1;
        reclaim_next_nxt |= response_next[bank];
        reclaim_uncorrectable_nxt |= response_uncorrectable[bank];
      end
    end
  end

  logic  [NUM_PORTS-1:0] walk_rvalid_r;
  page_t [NUM_PORTS-1:0] walk_next_r;
  logic  [NUM_PORTS-1:0] walk_uncorrectable_r;
  logic  [NUM_BANKS-1:0] list_rvalid_r;
  page_t [NUM_BANKS-1:0] list_rdata_r;
  logic  [NUM_BANKS-1:0] list_uncorrectable_r;
  logic                  reclaim_rvalid_r;
  page_t                 reclaim_next_r;
  logic                  reclaim_uncorrectable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_rvalid_r           <= '0;
      walk_uncorrectable_r    <= '0;
      list_rvalid_r           <= '0;
      list_uncorrectable_r    <= '0;
      reclaim_rvalid_r        <= 1'b0;
      reclaim_uncorrectable_r <= 1'b0;
    end else begin
      walk_rvalid_r           <= walk_rvalid_nxt;
      walk_uncorrectable_r    <= walk_uncorrectable_nxt;
      list_rvalid_r           <= response_list;
      list_uncorrectable_r    <= response_list & response_uncorrectable;
      reclaim_rvalid_r        <= reclaim_rvalid_nxt;
      reclaim_uncorrectable_r <= reclaim_uncorrectable_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    walk_next_r    <= walk_next_nxt;
    list_rdata_r   <= response_next;
    reclaim_next_r <= reclaim_next_nxt;
  end

  assign o_walk_rvalid           = walk_rvalid_r;
  assign o_walk_next             = walk_next_r;
  assign o_walk_uncorrectable    = walk_uncorrectable_r;
  assign o_list_rvalid           = list_rvalid_r;
  assign o_list_rdata            = list_rdata_r;
  assign o_list_uncorrectable    = list_uncorrectable_r;
  assign o_reclaim_rvalid        = reclaim_rvalid_r;
  assign o_reclaim_next          = reclaim_next_r;
  assign o_reclaim_uncorrectable = reclaim_uncorrectable_r;

  // Register error flags per bank; the access report of a read comes with its response
  logic       [NUM_BANKS-1:0] error_corrected_r;
  logic       [NUM_BANKS-1:0] error_uncorrectable_r;
  index_t     [NUM_BANKS-1:0] error_index_r;
  link_kind_e [NUM_BANKS-1:0] error_kind_r;
  logic                       scrub_uncorrectable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_corrected_r     <= '0;
      error_uncorrectable_r <= '0;
      scrub_uncorrectable_r <= 1'b0;
    end else begin
      error_corrected_r     <= response_corrected;
      error_uncorrectable_r <= response_uncorrectable;
      scrub_uncorrectable_r <= (response_scrub & response_uncorrectable) != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    error_index_r <= response_index;
    error_kind_r  <= o_access_kind;
  end

  assign o_scrub_uncorrectable = scrub_uncorrectable_r;

  // Capture the lowest-numbered bank with an error
  logic          error_valid_nxt;
  link_capture_t error_capture_nxt;
  logic          error_valid_r;
  link_capture_t error_capture_r;

  always_comb begin
    error_valid_nxt   = 1'b0;
    error_capture_nxt = '0;
    for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
      if (error_corrected_r[bank] || error_uncorrectable_r[bank]) begin
        error_valid_nxt                 = 1'b1;
        error_capture_nxt.valid         = 1'b1;
        error_capture_nxt.uncorrectable = error_uncorrectable_r[bank];
        error_capture_nxt.kind          = error_kind_r[bank];
        error_capture_nxt.page          = 16'({BANK_W'(bank), error_index_r[bank]});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_valid_r <= 1'b0;
    end else begin
      error_valid_r <= error_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    error_capture_r <= error_capture_nxt;
  end

  assign o_error_valid   = error_valid_r;
  assign o_error_capture = error_capture_r;

  // Count the errors of each cycle for the register file, a cycle after the flags
  event_count_t corrected_inc_r;
  event_count_t uncorrectable_inc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corrected_inc_r     <= '0;
      uncorrectable_inc_r <= '0;
    end else begin
      corrected_inc_r     <= event_count_t'($countones(error_corrected_r));
      uncorrectable_inc_r <= event_count_t'($countones(error_uncorrectable_r));
    end
  end

  assign o_corrected     = corrected_inc_r;
  assign o_uncorrectable = uncorrectable_inc_r;

  if ((1 << ORDER_PTR_W) != CHAIN_ORDER_DEPTH) begin : g_order_depth_check
    $error("CHAIN_ORDER_DEPTH must be a power of two");
  end

  // Check only after the first reset, as simulation starts from random state
  logic checks_on;

`ifndef SYNTHESIS
  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );
`else
  assign checks_on = 1'b1;
`endif

  // verilog_format: off
`ifndef SYNTHESIS
  logic [NUM_BANKS-1:0] response_single;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      response_single[bank] =
          $onehot({response_walk[bank], response_list[bank], response_reclaim[bank],
              response_scrub[bank]});
    end
  end

  // Chain writes arrive only when ready
  a_chain_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_chain_valid |-> o_chain_ready[chain_bank])
  else $error("%m: chain write to bank %0d without ready", chain_bank);

  // Order FIFO never overflows
  a_order_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      order_count_r <= ORDER_COUNT_W'(CHAIN_ORDER_DEPTH))
  else $error("%m: chain order FIFO count out of range");

  // Every read response has exactly one destination
  a_response_destination :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      response_valid == response_single)
  else $error("%m: read response without a single destination");

  // Reclaim is granted by one bank at most
  a_reclaim_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      $onehot0(reclaim_grant))
  else $error("%m: reclaim granted in more than one bank");

  // Written count never exceeds queued count
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_checks
    a_written_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        (written_r[bank] <= outstanding_r[bank]) &&
            (outstanding_r[bank] <= BANK_PENDING_W'(CHAIN_QUEUE_DEPTH)))
    else $error("%m: chain write counts of bank %0d out of range", bank);

    // The scrubber reads only entries below the bump pointer, which have been written
    a_scrub_below_bump :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        scrub_grant[bank] |-> ({1'b0, scrub_index} < i_bump[bank]))
    else $error("%m: scrubber read of entry %0d of bank %0d above the bump pointer", scrub_index, bank);

    // List reads answer LINK_READ_LATENCY cycles after their grant, unless a reset came between
    a_list_no_spurious :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        o_list_rvalid[bank] == ($past(response_list[bank]) && $past(i_rst_n)))
    else $error("%m: list read response of bank %0d out of step with its grant", bank);
  end

  // Count the edges since reset up to the longest look-back below. The checks that look back wait
  // for it, so that none of them compares a value from before a reset.
  logic look_back_on;

  ism_look_back #(
      .DEPTH(LINK_READ_LATENCY)
  ) u_look_back (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (look_back_on)
  );

  // Walker reads answer exactly LINK_READ_LATENCY cycles after the grant from the slot
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_walk_checks
    a_walk_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        walk_served[port] |-> ##LINK_READ_LATENCY o_walk_rvalid[port])
    else $error("%m: walker %0d response missing", port);

    a_walk_no_spurious :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
        o_walk_rvalid[port] |-> $past(walk_served[port], LINK_READ_LATENCY))
    else $error("%m: walker %0d response without a request", port);

    // A slot is served only while it holds a request, and by one bank
    a_walk_slot_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        walk_served[port] |-> walk_slot_valid_r[port])
    else $error("%m: walker %0d slot served while empty", port);

    a_walk_slot_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        walk_slot_valid_r[port] && !walk_served[port] |=>
            walk_slot_valid_r[port] && $stable(walk_slot_page_r[port]))
    else $error("%m: walker %0d slot dropped or changed a request", port);
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_walk_single
    for (genvar other = bank + 1; other < NUM_BANKS; other++) begin : g_other
      a_walk_one_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
          (walk_grant[bank] & walk_grant[other]) == '0)
      else $error("%m: walker slot served by banks %0d and %0d", bank, other);
    end
  end

  // Reclaim reads answer exactly LINK_READ_LATENCY cycles after the grant from the slot
  a_reclaim_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      reclaim_served |-> ##LINK_READ_LATENCY o_reclaim_rvalid)
  else $error("%m: reclaim response missing");

  a_reclaim_no_spurious :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
      o_reclaim_rvalid |-> $past(reclaim_served, LINK_READ_LATENCY))
  else $error("%m: reclaim response without a request");

  // The reclaim slot never overruns, and keeps its requests in order until served
  a_reclaim_slot_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (reclaim_count_r != 2'd3) && (!reclaim_served || reclaim_head_valid))
  else $error("%m: reclaim slot overrun or served while empty");

  a_reclaim_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      1'b1 |=> reclaim_count_r ==
          $past(reclaim_count_r + 2'(reclaim_take) - 2'(reclaim_served)))
  else $error("%m: reclaim slot lost or doubled a request");

  a_reclaim_slot_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      reclaim_head_valid && !reclaim_served |=> $stable(reclaim_slot_page_r[0]))
  else $error("%m: reclaim slot head changed before its grant");

  // Reclaim shows itself busy from the cycle before each read
  a_reclaim_busy_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on)
      i_reclaim_valid |-> $past(i_reclaim_busy))
  else $error("%m: reclaim read without busy in the cycle before");
`endif
  // verilog_format: on

endmodule
