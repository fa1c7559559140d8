// Link memory bank with its arbiter

module ism_link_bank
  import ism_pkg::*;
#(
    parameter int CHAIN_QUEUE_DEPTH = 4
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_bank_on,
    input logic        i_bank_awake,
    input logic [15:0] i_light_sleep_idle,

    // Chain write queue
    input  logic                i_chain_push,
    input  index_t              i_chain_index,
    input  logic   [LINK_W-1:0] i_chain_code,
    input  logic                i_chain_inject,
    output logic                o_chain_write,

    // Walker reads, already steered to this bank
    input  logic   [NUM_PORTS-1:0] i_walk_request,
    input  index_t [NUM_PORTS-1:0] i_walk_index,
    input  logic   [NUM_PORTS-1:0] i_walk_scheduled,
    output logic   [NUM_PORTS-1:0] o_walk_grant,

    // Free-list port, taken into a two-entry slot
    input  logic       i_list_valid,
    input  logic       i_list_write,
    input  logic       i_list_null,
    input  index_t     i_list_index,
    input  page_t      i_list_wdata,
    input  link_flip_t i_list_flip,
    output logic       o_list_ready,

    // Reclaim reads, from the head of the reclaim slot
    input  logic   i_reclaim_request,
    input  index_t i_reclaim_index,
    input  logic   i_reclaim_boost,
    output logic   o_reclaim_grant,

    // Requests entering a slot in this cycle, and reclaim reads slotted for this bank
    input logic i_wake,
    input logic i_slot_busy,

    // Scrubber reads
    input  logic   i_scrub_request,
    input  index_t i_scrub_index,
    output logic   o_scrub_grant,

    // Read response, one cycle after the grant
    output logic                   o_response_valid,
    output logic   [NUM_PORTS-1:0] o_response_walk,
    output logic                   o_response_list,
    output logic                   o_response_reclaim,
    output logic                   o_response_scrub,
    output index_t                 o_response_index,
    output page_t                  o_response_next,
    output logic                   o_response_corrected,
    output logic                   o_response_uncorrectable,

    // Access report, one cycle after the access
    output logic       o_access_valid,
    output link_kind_e o_access_kind,
    output logic       o_inject_written,
    output logic       o_light_sleep,

    // Requests, queued writes or a read in flight
    output logic o_busy
);

  localparam int QUEUE_PTR_W = $clog2(CHAIN_QUEUE_DEPTH);

  typedef logic [QUEUE_PTR_W-1:0] queue_ptr_t;

  typedef enum logic [2:0] {
    GRANT_NONE,
    GRANT_WALK,
    GRANT_CHAIN,
    GRANT_LIST,
    GRANT_RECLAIM,
    GRANT_FIX,
    GRANT_SCRUB
  } grant_e;

  // Chain write queue
  logic       [CHAIN_QUEUE_DEPTH-1:0]             queue_valid_r;
  logic       [CHAIN_QUEUE_DEPTH-1:0]             queue_valid_nxt;
  index_t     [CHAIN_QUEUE_DEPTH-1:0]             queue_index_r;
  logic       [CHAIN_QUEUE_DEPTH-1:0][LINK_W-1:0] queue_code_r;
  logic       [CHAIN_QUEUE_DEPTH-1:0]             queue_inject_r;
  queue_ptr_t                                     queue_head_r;
  queue_ptr_t                                     queue_head_nxt;
  queue_ptr_t                                     queue_tail_r;
  queue_ptr_t                                     queue_tail_nxt;
  logic                                           chain_pending;
  logic                                           chain_pop;

  always_comb begin
    queue_valid_nxt = queue_valid_r;
    queue_head_nxt  = queue_head_r;
    queue_tail_nxt  = queue_tail_r;
    if (chain_pop) begin
      queue_valid_nxt[queue_head_r] = 1'b0;
      queue_head_nxt                = queue_head_r + QUEUE_PTR_W'(1);
    end
    if (i_chain_push) begin
      queue_valid_nxt[queue_tail_r] = 1'b1;
      queue_tail_nxt                = queue_tail_r + QUEUE_PTR_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
    end else begin
      queue_valid_r <= queue_valid_nxt;
      queue_head_r  <= queue_head_nxt;
      queue_tail_r  <= queue_tail_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_chain_push) begin
      queue_index_r[queue_tail_r]  <= i_chain_index;
      queue_code_r[queue_tail_r]   <= i_chain_code;
      queue_inject_r[queue_tail_r] <= i_chain_inject;
    end
  end

  assign chain_pending = queue_valid_r[queue_head_r];

  // Free-list slot of two entries. Each entry keeps the queued chain writes that are older than
  // it, so that accesses of one entry keep their issue order.
  typedef struct packed {
    logic                         write;
    logic                         null_write;
    index_t                       index;
    page_t                        wdata;
    link_flip_t                   flip;
    logic [CHAIN_QUEUE_DEPTH-1:0] older;
  } list_entry_t;

  list_entry_t [                  1:0] list_entry_r;
  list_entry_t [                  1:0] list_entry_nxt;
  logic        [                  1:0] list_count_r;
  logic        [                  1:0] list_count_nxt;
  logic                                list_head_r;
  logic                                list_tail;
  list_entry_t                         list_head;
  list_entry_t                         list_incoming;
  logic                                list_pending;
  logic                                list_push;
  logic                                list_pop;
  logic        [CHAIN_QUEUE_DEPTH-1:0] chain_pop_mask_r;

  assign list_head    = list_entry_r[list_head_r];
  assign list_tail    = list_head_r ^ list_count_r[0];
  assign list_pending = (list_count_r != '0);
  assign o_list_ready = (list_count_r != 2'd2);
  assign list_push    = i_list_valid && o_list_ready && i_bank_on;

  // Clear the age of a chain write a cycle after it is performed, which keeps the arbitration off
  // the slot registers, as the pointers do for a grant. Until then its queue entry is no longer valid, or holds a younger write
  // that cannot yet be at the head, so the stale age can only hold a list access back a cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_pop_mask_r <= '0;
    end else begin
      chain_pop_mask_r <= '0;
      chain_pop_mask_r[queue_head_r] <= chain_pop;
    end
  end

  // A chain write taken in the same cycle counts as the younger one, which keeps the chain-write
  // inputs off the slot registers
  assign list_incoming = '{
          write: i_list_write,
          null_write: i_list_null,
          index: i_list_index,
          wdata: i_list_wdata,
          flip: i_list_flip,
          older: queue_valid_r
      };

  always_comb begin
    list_entry_nxt = list_entry_r;
    list_count_nxt = list_count_r;
    for (int entry = 0; entry < 2; entry++) begin
      list_entry_nxt[entry].older = list_entry_r[entry].older & ~chain_pop_mask_r;
    end
    if (list_push) begin
      list_entry_nxt[list_tail] = list_incoming;
    end
    list_count_nxt = list_count_r + 2'(list_push) - 2'(list_pop);
    if (!i_bank_on) begin
      list_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_count_r <= '0;
      list_head_r  <= 1'b0;
    end else begin
      list_count_r <= list_count_nxt;
      list_head_r  <= list_head_r ^ list_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    list_entry_r <= list_entry_nxt;
  end

  // Find slotted list writes of an entry, and hold a chain write behind an older list access
  logic [1:0] list_entry_valid;
  logic       chain_blocked;
  logic       chain_ready;

  always_comb begin
    list_entry_valid = {2{list_count_r == 2'd2}};
    list_entry_valid[list_head_r] = (list_count_r != '0);
  end

  function automatic logic list_write_hit(index_t index, logic [1:0] valid,
                                          list_entry_t [1:0] entries);
    logic hit;
    hit = 1'b0;
    for (int entry = 0; entry < 2; entry++) begin
      hit |= valid[entry] && entries[entry].write && (entries[entry].index == index);
    end
    return hit;
  endfunction

  always_comb begin
    chain_blocked = 1'b0;
    for (int entry = 0; entry < 2; entry++) begin
      chain_blocked |= list_entry_valid[entry] && !list_entry_r[entry].older[queue_head_r] &&
          (list_entry_r[entry].index == queue_index_r[queue_head_r]);
    end
  end

  assign chain_ready = chain_pending && !chain_blocked;

  // Hold reads and list writes behind queued writes to the same entry
  function automatic logic queue_hit(index_t index, logic [CHAIN_QUEUE_DEPTH-1:0] valid,
                                     index_t [CHAIN_QUEUE_DEPTH-1:0] entries);
    logic hit;
    hit = 1'b0;
    for (int entry = 0; entry < CHAIN_QUEUE_DEPTH; entry++) begin
      hit |= valid[entry] && (entries[entry] == index);
    end
    return hit;
  endfunction

  logic [NUM_PORTS-1:0] walk_eligible;
  logic [NUM_PORTS-1:0] walk_scheduled;
  logic [NUM_PORTS-1:0] walk_best_effort;
  logic                 list_eligible;
  logic                 reclaim_eligible;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      walk_eligible[port] = i_walk_request[port] &&
          !queue_hit(i_walk_index[port], queue_valid_r, queue_index_r) &&
          !list_write_hit(i_walk_index[port], list_entry_valid, list_entry_r);
    end
  end

  assign walk_scheduled = walk_eligible & i_walk_scheduled;
  assign walk_best_effort = walk_eligible & ~i_walk_scheduled;
  // A list access waits only for older chain writes of its entry, as a younger one waits for it
  assign list_eligible = list_pending && !queue_hit(
      list_head.index, queue_valid_r & list_head.older, queue_index_r
  );
  assign reclaim_eligible = i_reclaim_request && !queue_hit(
      i_reclaim_index, queue_valid_r, queue_index_r
  ) && !list_write_hit(
      i_reclaim_index, list_entry_valid, list_entry_r
  );

  // Pick walkers round robin
  function automatic logic [NUM_PORTS-1:0] lowest_one(logic [NUM_PORTS-1:0] requests);
    logic [NUM_PORTS-1:0] first;
    logic                 found;
    first = '0;
    found = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      first[port] = requests[port] && !found;
      found |= requests[port];
    end
    return first;
  endfunction

  logic [NUM_PORTS-1:0] rr_mask_r;
  logic [NUM_PORTS-1:0] rr_mask_nxt;
  logic [NUM_PORTS-1:0] walk_candidates;
  logic [NUM_PORTS-1:0] walk_pick;

  assign walk_candidates = (walk_scheduled != '0) ? walk_scheduled : walk_best_effort;

  always_comb begin
    if ((walk_candidates & rr_mask_r) != '0) begin
      walk_pick = lowest_one(walk_candidates & rr_mask_r);
    end else begin
      walk_pick = lowest_one(walk_candidates);
    end
  end

  // Scrubber write-back slot
  logic   fix_valid_r;
  logic   fix_valid_nxt;
  index_t fix_index_r;
  page_t  fix_next_r;
  logic   fix_load;
  logic   fix_stale;
  logic   fix_ready;
  logic   write_r;

  // Read tracking, declared here for the scrubber and light-sleep rules
  logic   read_valid_r;
  logic   read_scrub_r;
  index_t access_index_r;
  logic   read_corrected;
  logic   scrub_eligible;

  // Take one scrubber read at a time, so that its write-back always finds the slot free. A
  // slotted null write may still be on its way to an entry below the bump pointer.
  assign scrub_eligible = i_scrub_request && !fix_ready && !read_scrub_r && !list_pending;

  // Count idle cycles toward light sleep, by the data banks' rule
  logic sleep;
  logic awake;
  logic macro_sleep;
  logic activity;
  logic stay_awake;

  assign activity = (i_walk_request != '0) || list_pending || i_list_valid || i_reclaim_request ||
      i_slot_busy || i_wake || i_chain_push || (queue_valid_r != '0) || i_scrub_request ||
      fix_valid_r || read_valid_r;
  assign stay_awake = activity || !i_bank_on;

  // Grant an access only once the bank has been out of light sleep for LIGHT_SLEEP_WAKE cycles. The
  // macro leaves light sleep one cycle ahead of the bank, in the cycle of the request that wakes
  // it, so it has been out for as many cycles before the grant cycle, in which it takes the access.
  /* verilator lint_off PINCONNECTEMPTY */
  // The link bank decides and accesses in one cycle, so it needs no flag for the next
  ism_light_sleep #(
      .AWAKE_LEAST(LIGHT_SLEEP_WAKE)
  ) u_light_sleep (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_stay_awake  (stay_awake),
      .i_idle_setting(i_light_sleep_idle),
      .o_light_sleep (sleep),
      .o_awake       (awake),
      .o_awake_next  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_light_sleep = sleep;
  assign macro_sleep   = sleep && !stay_awake && (i_light_sleep_idle != '0);

  // Arbitrate one access per cycle, the scrubber last. A waking bank is powered but takes no
  // access until its wake completes.
  grant_e grant;

  always_comb begin
    grant = GRANT_NONE;
    if (!i_bank_on || !i_bank_awake || !awake) begin
      grant = GRANT_NONE;
    end else if (reclaim_eligible && i_reclaim_boost) begin
      grant = GRANT_RECLAIM;
    end else if (walk_scheduled != '0) begin
      grant = GRANT_WALK;
    end else if (chain_ready) begin
      grant = GRANT_CHAIN;
    end else if (walk_best_effort != '0) begin
      grant = GRANT_WALK;
    end else if (list_eligible) begin
      grant = GRANT_LIST;
    end else if (reclaim_eligible) begin
      grant = GRANT_RECLAIM;
    end else if (fix_ready) begin
      grant = GRANT_FIX;
    end else if (scrub_eligible) begin
      grant = GRANT_SCRUB;
    end
  end

  assign o_walk_grant    = (grant == GRANT_WALK) ? walk_pick : '0;
  assign chain_pop       = (grant == GRANT_CHAIN);
  assign o_chain_write   = chain_pop;
  assign list_pop        = (grant == GRANT_LIST);
  assign o_reclaim_grant = (grant == GRANT_RECLAIM);
  assign o_scrub_grant   = (grant == GRANT_SCRUB);

  // Advance the round-robin mask past the granted walker
  always_comb begin
    rr_mask_nxt = rr_mask_r;
    if (grant == GRANT_WALK) begin
      rr_mask_nxt = ~(walk_pick | (walk_pick - NUM_PORTS'(1)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_mask_r <= '0;
    end else begin
      rr_mask_r <= rr_mask_nxt;
    end
  end

  // Encode free-list writes, flipping the injected bits
  page_t              list_page;
  logic  [ ECC_W-1:0] list_check;
  logic  [LINK_W-1:0] list_code;

  assign list_page = list_head.null_write ? LINK_NULL : list_head.wdata;

  ism_secded_encode #(
      .DATA_W(PAGE_W)
  ) u_list_encode (
      .i_data (list_page),
      .o_check(list_check)
  );

  assign list_code = {list_check, list_page} ^ LINK_W'(list_head.flip);

  // Encode the scrubber write-back
  logic [ ECC_W-1:0] fix_check;
  logic [LINK_W-1:0] fix_code;

  ism_secded_encode #(
      .DATA_W(PAGE_W)
  ) u_fix_encode (
      .i_data (fix_next_r),
      .o_check(fix_check)
  );

  assign fix_code = {fix_check, fix_next_r};

  // Select the memory access
  logic                memory_enable;
  logic                memory_write;
  index_t              memory_index;
  logic   [LINK_W-1:0] memory_wdata;
  index_t              walk_index;

  always_comb begin
    walk_index = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      walk_index |= walk_pick[port] ? i_walk_index[port] : '0;
    end
  end

  always_comb begin
    memory_enable = (grant != GRANT_NONE);
    memory_write  = 1'b0;
    memory_index  = walk_index;
    memory_wdata  = queue_code_r[queue_head_r];
    case (grant)
      GRANT_CHAIN: begin
        memory_write = 1'b1;
        memory_index = queue_index_r[queue_head_r];
      end
      GRANT_LIST: begin
        memory_write = list_head.write;
        memory_index = list_head.index;
        memory_wdata = list_code;
      end
      GRANT_RECLAIM: begin
        memory_index = i_reclaim_index;
      end
      GRANT_FIX: begin
        memory_write = 1'b1;
        memory_index = fix_index_r;
        memory_wdata = fix_code;
      end
      GRANT_SCRUB: begin
        memory_index = i_scrub_index;
      end
      default: begin
      end
    endcase
  end

  logic [LINK_W-1:0] memory_rdata;

  ism_sram_1rw #(
      .DEPTH      (PAGES_PER_BANK),
      .WIDTH      (LINK_W),
      .WAKE_CYCLES(LIGHT_SLEEP_WAKE)
  ) u_sram (
      .i_clk        (i_clk),
      .i_enable     (memory_enable),
      .i_write      (memory_write),
      .i_addr       (memory_index),
      .i_wdata      (memory_wdata),
      .o_rdata      (memory_rdata),
      .i_light_sleep(macro_sleep),
      .i_shutdown   (!i_bank_on)
  );

  // Report a corrupted write one cycle after it, as the grant decides it late
  logic inject_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_written_r <= 1'b0;
    end else begin
      inject_written_r <= (chain_pop && queue_inject_r[queue_head_r]) ||
          (list_pop && list_head.write && (list_head.flip != '0));
    end
  end

  assign o_inject_written = inject_written_r;

  // Track the requester of each read
  logic                       read_valid_nxt;
  logic       [NUM_PORTS-1:0] read_walk_r;
  logic                       read_list_r;
  logic                       read_reclaim_r;
  link_kind_e                 access_kind_nxt;
  logic                       access_valid_r;
  link_kind_e                 access_kind_r;

  assign read_valid_nxt = memory_enable && !memory_write;

  always_comb begin
    access_kind_nxt = LINK_WALK_READ;
    case (grant)
      GRANT_CHAIN:   access_kind_nxt = LINK_CHAIN_WRITE;
      GRANT_RECLAIM: access_kind_nxt = LINK_RECLAIM_READ;
      GRANT_FIX:     access_kind_nxt = LINK_SCRUB_WRITE;
      GRANT_SCRUB:   access_kind_nxt = LINK_SCRUB_READ;
      GRANT_LIST: begin
        if (!list_head.write) begin
          access_kind_nxt = LINK_LIST_POP;
        end else if (list_head.null_write) begin
          access_kind_nxt = LINK_NULL_WRITE;
        end else begin
          access_kind_nxt = LINK_LIST_PUSH;
        end
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r   <= 1'b0;
      read_walk_r    <= '0;
      read_list_r    <= 1'b0;
      read_reclaim_r <= 1'b0;
      read_scrub_r   <= 1'b0;
      access_valid_r <= 1'b0;
      access_kind_r  <= LINK_WALK_READ;
    end else begin
      read_valid_r   <= read_valid_nxt;
      read_walk_r    <= o_walk_grant;
      read_list_r    <= list_pop && !list_head.write;
      read_reclaim_r <= o_reclaim_grant;
      read_scrub_r   <= o_scrub_grant;
      access_valid_r <= memory_enable;
      access_kind_r  <= access_kind_nxt;
    end
  end

  // Keep the index of every access, for the read response and the write-back slot
  always_ff @(posedge i_clk) begin
    access_index_r <= memory_index;
  end

  assign o_access_valid = access_valid_r;

  // Report busy from registers only, so a request of this cycle shows in the next. A raised
  // scrubber request counts, as the bank can grant it in the cycle the power manager tests it.
  assign o_busy = (i_walk_request != '0) || list_pending || i_reclaim_request || i_slot_busy ||
      (queue_valid_r != '0) || i_scrub_request || read_valid_r || fix_valid_r;
  assign o_access_kind = access_kind_r;

  // Correct the read data
  page_t read_next;
  logic  read_uncorrectable;

  ism_secded_decode #(
      .DATA_W(PAGE_W)
  ) u_decode (
      .i_data         (memory_rdata[PAGE_W-1:0]),
      .i_check        (memory_rdata[LINK_W-1:PAGE_W]),
      .o_data         (read_next),
      .o_corrected    (read_corrected),
      .o_uncorrectable(read_uncorrectable)
  );

  assign o_response_valid = read_valid_r;
  assign o_response_walk = read_walk_r;
  assign o_response_list = read_list_r;
  assign o_response_reclaim = read_reclaim_r;
  assign o_response_scrub = read_scrub_r;
  assign o_response_index = access_index_r;
  assign o_response_next = read_next;
  assign o_response_corrected = read_valid_r && read_corrected;
  assign o_response_uncorrectable = read_valid_r && read_uncorrectable;

  // Register each write of the memory for the write-back slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
    end else begin
      write_r <= memory_enable && memory_write;
    end
  end

  // Drop a write-back one cycle after any write of its entry, as that write is newer, and hold
  // it off in that cycle. The registered compare keeps the walker pages, which decide the access
  // of this cycle, off the slot.
  assign fix_stale = write_r && (access_index_r == fix_index_r);
  assign fix_ready = fix_valid_r && !fix_stale;

  // Keep a corrected scrubber read for write-back
  assign fix_load  = read_scrub_r && read_corrected;

  // Free the slot with its write, so it adds no cycle before light sleep
  always_comb begin
    fix_valid_nxt = fix_ready && (grant != GRANT_FIX);
    if (fix_load) begin
      fix_valid_nxt = 1'b1;
    end
    if (!i_bank_on) begin
      fix_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_valid_r <= 1'b0;
    end else begin
      fix_valid_r <= fix_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_scrub_r) begin
      fix_index_r <= access_index_r;
      fix_next_r  <= read_next;
    end
  end

  localparam int QUEUE_COUNT_W = $clog2(CHAIN_QUEUE_DEPTH + 1);

  logic       [QUEUE_COUNT_W-1:0] queue_count;
  queue_ptr_t                     queue_distance;
  logic       [QUEUE_COUNT_W-1:0] queue_span;

  assign queue_count = QUEUE_COUNT_W'($countones(queue_valid_r));
  assign queue_distance = queue_tail_r - queue_head_r;
  assign queue_span = QUEUE_COUNT_W'(queue_distance);

  if ((1 << QUEUE_PTR_W) != CHAIN_QUEUE_DEPTH) begin : g_queue_depth_check
    $error("CHAIN_QUEUE_DEPTH must be a power of two");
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
  // One access per cycle
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      $onehot0({o_walk_grant, chain_pop, list_pop, o_reclaim_grant, o_scrub_grant,
          grant == GRANT_FIX}))
  else $error("%m: more than one access granted");

  // No access while shut down or in light sleep
  a_off_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !i_bank_on |-> !memory_enable)
  else $error("%m: access to a shut-down bank");

  a_waking_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !i_bank_awake |-> !memory_enable)
  else $error("%m: access to a waking or shut-down bank");

  a_asleep_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (sleep || !awake) |-> !memory_enable)
  else $error("%m: access to a bank in light sleep or within its wake time");

  // A request wakes a sleeping bank after exactly one cycle
  a_sleep_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      sleep && activity |=> !sleep)
  else $error("%m: light-sleep exit took more than one cycle");

  // Grants only to requesters
  a_walk_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (o_walk_grant & ~i_walk_request) == '0)
  else $error("%m: walker granted without a request");

  a_list_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      list_pop |-> list_pending)
  else $error("%m: list port granted without a request");

  a_reclaim_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_reclaim_grant |-> i_reclaim_request)
  else $error("%m: reclaim granted without a request");

  a_scrub_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_scrub_grant |-> i_scrub_request)
  else $error("%m: scrubber granted without a request");

  // The scrubber takes only otherwise idle cycles
  a_scrub_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (o_scrub_grant || grant == GRANT_FIX) |->
          !chain_ready && (walk_eligible == '0) && !list_eligible && !reclaim_eligible)
  else $error("%m: scrubber access took a cycle another requester could use");

  // The write-back slot is free whenever a corrected scrubber read arrives
  a_fix_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      fix_load |-> !fix_valid_r)
  else $error("%m: scrubber write-back slot overwritten");

  // Queue never overflows
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_chain_push |-> !queue_valid_r[queue_tail_r] || chain_pop)
  else $error("%m: chain write queue overflow");

  // Valid entries stay contiguous from the head
  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      queue_count == queue_span ||
          (queue_count == QUEUE_COUNT_W'(CHAIN_QUEUE_DEPTH) && queue_span == '0))
  else $error("%m: chain write queue pointers and valid bits disagree");

  // Scheduled walker reads never wait behind anything but a boosted reclaim
  a_scheduled_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_bank_on && i_bank_awake && awake && (walk_scheduled != '0) && !o_reclaim_grant |->
          (o_walk_grant & walk_scheduled) != '0)
  else $error("%m: scheduled walker read passed over");

  // The list slot never overruns, and takes and hands on one request at a time
  a_list_slot_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (list_count_r != 2'd3) && (!list_push || (list_count_r != 2'd2)))
  else $error("%m: list slot overrun");

  // Expect an empty slot after a reset or shutdown cycle. A slot write offered during reset must
  // not count, and an attempt that starts in the last reset cycle is not always disabled.
  a_list_slot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      1'b1 |=> list_count_r == ($past(i_rst_n && i_bank_on) ?
          $past(list_count_r + 2'(list_push) - 2'(list_pop)) : 2'd0))
  else $error("%m: list slot lost or doubled a request");

  a_list_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_bank_on && list_pending && !list_pop |=> $stable(list_head.index) &&
          $stable(list_head.write) && $stable(list_head.wdata))
  else $error("%m: list slot head changed before its grant");

  // Writes of one entry keep their issue order across the chain queue and the list slot
  a_chain_after_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      chain_pop |-> !chain_blocked)
  else $error("%m: chain write passed an older list access of its entry");

  a_list_after_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      list_pop |-> !queue_hit(list_head.index, queue_valid_r & list_head.older, queue_index_r))
  else $error("%m: list access passed an older chain write of its entry");

  // Reads never pass a queued or slotted write to the same entry
  logic walk_hazard;

  assign walk_hazard = queue_hit(walk_index, queue_valid_r, queue_index_r) ||
      list_write_hit(walk_index, list_entry_valid, list_entry_r);

  a_walk_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (grant == GRANT_WALK) |-> !walk_hazard)
  else $error("%m: walker read passed a queued write");
  // verilog_format: on

endmodule
