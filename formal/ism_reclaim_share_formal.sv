// Link reclaim share proof harness

module ism_reclaim_share_formal
  import ism_pkg::*;
#(
    // Pin the share to 1 with light sleep on, the case that leaves no cycle for a light-sleep exit
    parameter bit SHARE_ONE_SLEEP = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Environment choices
    input page_t                                          i_watched_page,
    input logic         [NUM_BANKS-1:0]                   i_bank_on,
    input logic         [          7:0]                   i_reclaim_share,
    input logic         [         15:0]                   i_light_sleep_idle,
    input setting_t                                       i_scrub_interval,
    input link_inject_t                                   i_inject,
    input logic         [NUM_BANKS-1:0][BANK_COUNT_W-1:0] i_bump,
    input logic                                           i_chain_valid,
    input page_t                                          i_chain_page,
    input page_t                                          i_chain_next,
    input port_t                                          i_chain_tag,
    input logic         [NUM_PORTS-1:0]                   i_walk_valid,
    input page_t        [NUM_PORTS-1:0]                   i_walk_page,
    input logic         [NUM_PORTS-1:0]                   i_walk_scheduled,
    input logic         [NUM_BANKS-1:0]                   i_list_valid,
    input logic         [NUM_BANKS-1:0]                   i_list_write,
    input logic         [NUM_BANKS-1:0]                   i_list_null,
    input index_t       [NUM_BANKS-1:0]                   i_list_index,
    input page_t        [NUM_BANKS-1:0]                   i_list_wdata,
    input logic                                           i_reclaim_valid,
    input page_t                                          i_reclaim_page,
    input logic                                           i_reclaim_busy
);

  // Link ports
  logic          [NUM_BANKS-1:0] chain_ready;
  logic                          chain_done;
  port_t                         chain_done_tag;
  logic          [NUM_PORTS-1:0] walk_ready;
  logic          [NUM_PORTS-1:0] walk_rvalid;
  page_t         [NUM_PORTS-1:0] walk_next;
  logic          [NUM_PORTS-1:0] walk_uncorrectable;
  logic          [NUM_BANKS-1:0] list_ready;
  logic          [NUM_BANKS-1:0] list_rvalid;
  page_t         [NUM_BANKS-1:0] list_rdata;
  logic          [NUM_BANKS-1:0] list_uncorrectable;
  logic                          reclaim_ready;
  logic                          reclaim_rvalid;
  page_t                         reclaim_next;
  logic                          reclaim_uncorrectable;
  logic          [NUM_BANKS-1:0] access_valid;
  link_kind_e    [NUM_BANKS-1:0] access_kind;
  ism_csr_pkg::event_count_t     corrected;
  ism_csr_pkg::event_count_t     uncorrectable;
  logic                          error_valid;
  link_capture_t                 error_capture;
  logic                          scrub_pass;
  logic                          scrub_uncorrectable;
  logic                          inject_done;
  logic          [NUM_BANKS-1:0] light_sleep;
  logic          [NUM_BANKS-1:0] bank_busy;

  ism_link u_link (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_bank_on              (i_bank_on),
      .i_bank_awake           (i_bank_on),
      .i_bank_draining        ('0),
      .i_reclaim_share        (i_reclaim_share),
      .i_light_sleep_idle     (i_light_sleep_idle),
      .i_scrub_interval       (i_scrub_interval),
      .i_inject               (i_inject),
      .i_bump                 (i_bump),
      .i_chain_valid          (i_chain_valid),
      .i_chain_page           (i_chain_page),
      .i_chain_next           (i_chain_next),
      .i_chain_tag            (i_chain_tag),
      .o_chain_ready          (chain_ready),
      .o_chain_done           (chain_done),
      .o_chain_done_tag       (chain_done_tag),
      .i_walk_valid           (i_walk_valid),
      .i_walk_page            (i_walk_page),
      .i_walk_scheduled       (i_walk_scheduled),
      .o_walk_ready           (walk_ready),
      .o_walk_rvalid          (walk_rvalid),
      .o_walk_next            (walk_next),
      .o_walk_uncorrectable   (walk_uncorrectable),
      .i_list_valid           (i_list_valid),
      .i_list_write           (i_list_write),
      .i_list_null            (i_list_null),
      .i_list_index           (i_list_index),
      .i_list_wdata           (i_list_wdata),
      .o_list_ready           (list_ready),
      .o_list_rvalid          (list_rvalid),
      .o_list_rdata           (list_rdata),
      .o_list_uncorrectable   (list_uncorrectable),
      .i_reclaim_valid        (i_reclaim_valid),
      .i_reclaim_page         (i_reclaim_page),
      .i_reclaim_busy         (i_reclaim_busy),
      .o_reclaim_ready        (reclaim_ready),
      .o_reclaim_rvalid       (reclaim_rvalid),
      .o_reclaim_next         (reclaim_next),
      .o_reclaim_uncorrectable(reclaim_uncorrectable),
      .o_access_valid         (access_valid),
      .o_access_kind          (access_kind),
      .o_corrected            (corrected),
      .o_uncorrectable        (uncorrectable),
      .o_error_valid          (error_valid),
      .o_error_capture        (error_capture),
      .o_scrub_pass           (scrub_pass),
      .o_scrub_uncorrectable  (scrub_uncorrectable),
      .o_inject_done          (inject_done),
      .o_light_sleep          (light_sleep),
      .o_bank_busy            (bank_busy)
  );

  // Count the cycles a read of the watched page has waited at the head of the reclaim slot
  logic         watched;
  logic         served;
  logic  [ 8:0] wait_r;
  logic         reclaim_held_r;
  page_t        reclaim_page_r;
  logic  [ 7:0] share_r;
  logic  [ 7:0] share;
  logic  [15:0] sleep_idle_r;
  page_t        watched_page_r;
  logic         reclaim_busy_r;

  assign watched = u_link.reclaim_head_valid && (u_link.reclaim_slot_page_r[0] == i_watched_page);
  assign served  = u_link.reclaim_served;
  assign share   = (i_reclaim_share == '0) ? 8'd1 : i_reclaim_share;

  always_ff @(posedge i_clk) begin
    reclaim_page_r <= i_reclaim_page;
    share_r        <= i_reclaim_share;
    sleep_idle_r   <= i_light_sleep_idle;
    watched_page_r <= i_watched_page;
    reclaim_busy_r <= i_reclaim_busy;
    if (!i_rst_n) begin
      wait_r         <= '0;
      reclaim_held_r <= 1'b0;
    end else begin
      reclaim_held_r <= i_reclaim_valid && !reclaim_ready;
      if (watched && !served) begin
        wait_r <= (wait_r == '1) ? wait_r : wait_r + 9'd1;
      end else begin
        wait_r <= '0;
      end
    end
  end

  // The read gets its slot within the share: at most share - 1 cycles of waiting before it
  logic share_met;

  assign share_met = !watched || served || ((wait_r + 9'd1) < {1'b0, share});

  // Strengthen the induction: the count matches the link's own, the bank of every slotted reclaim
  // read is out of light sleep, no queued chain write or slotted list write names the watched page,
  // and the list slots hold at most two accesses
  logic slot_bounded;
  logic wait_aligned;
  logic watched_awake;
  logic [NUM_BANKS-1:0] queue_clear;

  assign slot_bounded  = (u_link.reclaim_count_r != 2'd3);
  assign wait_aligned  = !watched || (wait_r == {1'b0, u_link.reclaim_wait_r});
  assign watched_awake = (!u_link.reclaim_head_valid ||
      !light_sleep[page_bank(u_link.reclaim_slot_page_r[0])]) &&
      ((u_link.reclaim_count_r != 2'd2) || !light_sleep[page_bank(u_link.reclaim_slot_page_r[1])]);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_queue
    always_comb begin
      queue_clear[bank] = (u_link.g_bank[bank].u_bank.list_count_r != 2'd3);
      for (int entry = 0; entry < 4; entry++) begin
        if (u_link.g_bank[bank].u_bank.queue_valid_r[entry] && (page_bank(
                i_watched_page
            ) == bank_t'(bank)) && (u_link.g_bank[bank].u_bank.queue_index_r[entry] == page_index(
                i_watched_page
            ))) begin
          queue_clear[bank] = 1'b0;
        end
      end
      for (int entry = 0; entry < 2; entry++) begin
        if (u_link.g_bank[bank].u_bank.list_entry_valid[entry] &&
            u_link.g_bank[bank].u_bank.list_entry_r[entry].write &&
            (page_bank(i_watched_page) == bank_t'(bank)) &&
            (u_link.g_bank[bank].u_bank.list_entry_r[entry].index == page_index(i_watched_page))) begin
          queue_clear[bank] = 1'b0;
        end
      end
    end
  end

  // Checks start once a reset has been seen
  logic reset_seen_r;
  logic checks_on;

  initial reset_seen_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  assign checks_on = reset_seen_r && i_rst_n;

  // Environment rules
  logic request_held;
  logic share_held;
  logic watched_clear;
  logic bank_on_held;
  logic busy_ahead;
  logic share_case;

  assign request_held = !reclaim_held_r || (i_reclaim_valid && (i_reclaim_page == reclaim_page_r));
  assign share_held = !checks_on ||
      ((i_reclaim_share == share_r) && (i_light_sleep_idle == sleep_idle_r));
  always_comb begin
    watched_clear = !i_chain_valid || (i_chain_page != i_watched_page);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (i_list_valid[bank] && i_list_write[bank] &&
          (i_watched_page == {bank_t'(bank), i_list_index[bank]})) begin
        watched_clear = 1'b0;
      end
    end
  end

  assign bank_on_held = i_bank_on[page_bank(i_watched_page)];
  assign busy_ahead = !i_reclaim_valid || reclaim_busy_r;
  assign share_case = !SHARE_ONE_SLEEP || ((i_reclaim_share == 8'd1) && (i_light_sleep_idle != '0));

  // Assertions
`ifdef FORMAL
  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    if (reset_seen_r) begin
      assume (i_watched_page == watched_page_r);
      assume (request_held);
      assume (share_held);
    end
    assume (i_reclaim_share != '0);
    assume (watched_clear);
    assume (bank_on_held);
    assume (busy_ahead);
    assume (share_case);
  end

  always_comb begin
    if (checks_on) begin
      c_share_wait : cover (watched && served && (wait_r == 9'd3) && (share == 8'd4));
    end
  end

  always_comb begin
    if (checks_on) begin
      a_reclaim_share : assert (share_met);
      a_reclaim_wait_aligned : assert (wait_aligned);
      a_reclaim_watched_awake : assert (watched_awake);
      a_reclaim_slot_bounded : assert (slot_bounded);
      a_reclaim_queue_clear : assert (queue_clear == '1);
    end
  end
`else
  // Same check as a concurrent assertion for the simulator
  a_reclaim_share_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) share_met)
  else
    $error(
        "%m: reclaim read of page %0d waited %0d cycles with a share of %0d",
        i_reclaim_page,
        wait_r + 1,
        share
    );

  a_reclaim_wait_aligned_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) wait_aligned)
  else $error("%m: wait count %0d differs from the link's", wait_r);

  a_reclaim_slot_bounded_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) slot_bounded)
  else $error("%m: reclaim slot count out of range");

  a_reclaim_watched_awake_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) watched_awake)
  else $error("%m: bank of a waiting reclaim read still in light sleep");

  a_reclaim_queue_clear_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) queue_clear == '1)
  else $error("%m: queued chain write names the watched page");
`endif

endmodule
