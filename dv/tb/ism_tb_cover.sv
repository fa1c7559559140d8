// Test plan cover points

module ism_tb_cover
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Streams and scheduler
    input logic [NUM_PORTS-1:0]                i_rx_tvalid,
    input logic [NUM_PORTS-1:0]                i_deq_valid,
    input logic [NUM_PORTS-1:0][CLASS_W-1:0]   i_deq_class,
    input logic [NUM_PORTS-1:0]                i_deq_ready,

    // Bank power
    input logic [NUM_BANKS-1:0] i_bank_awake,
    input logic [NUM_BANKS-1:0] i_bank_waking,
    input logic [NUM_BANKS-1:0] i_bank_draining,
    input logic [NUM_BANKS-1:0] i_bank_shutdown,
    input logic [NUM_BANKS-1:0] i_bank_light_sleep,
    input logic [NUM_BANKS-1:0] i_link_light_sleep,
    input logic                 i_write_wait,
    input logic                 i_wake_start,
    input logic                 i_cause_low,
    input logic                 i_cause_pressure,
    input logic                 i_cause_request,

    // Write path and admission
    input logic                              i_decision_valid,
    input port_map_t                         i_decision_refused,
    input drop_reason_e [NUM_PORTS-1:0]      i_decision_reason,
    input writer_state_t [NUM_PORTS-1:0]     i_writer_state,
    input logic                              i_chain_valid,
    input page_t                             i_chain_next,
    input port_t                             i_chain_tag,
    input logic                              i_enqueue_fire,
    input port_t                             i_enqueue_src,
    input logic                              i_discard_taken,
    input cell_count_t                       i_discard_cells,
    input logic                              i_enqueue_backlog,
    input logic                              i_commit_pending,
    input logic                              i_commit_applied,

    // Queues, flush and reclaim
    input logic   i_flush_start,
    input queue_t i_flush_queue,
    input logic   i_flush_remove,
    input logic   i_flush_remove_bound,
    input logic   i_flush_remove_shared,
    input logic   i_release_taken,
    input logic   i_release_head_only,
    input logic   i_finish_forward,

    // Link memory, audit and sweep
    input logic       [NUM_BANKS-1:0] i_link_access_valid,
    input link_kind_e [NUM_BANKS-1:0] i_link_access_kind,
    input logic       [NUM_BANKS-1:0] i_list_uncorrectable,
    input logic       [NUM_BANKS-1:0] i_list_rvalid,
    input logic       [NUM_BANKS-1:0] i_rebuild_done,
    input logic                       i_walk_uncorrectable,
    input logic                       i_sweep_busy,
    input logic                       i_sweep_done,
    input logic                       i_sweep_blocked,
    input logic       [         15:0] i_sweep_freed
);

  // Grants of the scheduler
  logic [NUM_PORTS-1:0] grant;
  logic [NUM_PORTS-1:0] back_to_back_seen_r;
  logic                 granted_r;

  assign grant = i_deq_valid & i_deq_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r           <= 1'b0;
      back_to_back_seen_r <= '0;
    end else begin
      granted_r           <= grant != '0;
      back_to_back_seen_r <= back_to_back_seen_r | (granted_r ? grant : '0);
    end
  end

  // Power states of the last edge
  logic [NUM_BANKS-1:0] awake_r;
  logic [NUM_BANKS-1:0] waking_r;
  logic [NUM_BANKS-1:0] draining_r;
  logic [NUM_BANKS-1:0] shutdown_r;
  logic [NUM_BANKS-1:0] light_sleep_r;
  logic [NUM_BANKS-1:0] link_light_sleep_r;
  logic                 commit_pending_r;

  always_ff @(posedge i_clk) begin
    awake_r            <= i_bank_awake;
    waking_r           <= i_bank_waking;
    draining_r         <= i_bank_draining;
    shutdown_r         <= i_bank_shutdown;
    light_sleep_r      <= i_bank_light_sleep;
    link_light_sleep_r <= i_link_light_sleep;
    commit_pending_r   <= i_commit_pending;
  end

  // Banks written by each port's frame in progress
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] frame_banks_r;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] frame_banks_nxt;
  logic                                jumbo_spans_awake;

  always_comb begin
    frame_banks_nxt   = frame_banks_r;
    jumbo_spans_awake = 1'b0;
    if (i_chain_valid) begin
      frame_banks_nxt[i_chain_tag][i_chain_next[PAGE_W-1-:BANK_W]] = 1'b1;
    end
    if (i_enqueue_fire) begin
      jumbo_spans_awake = (frame_banks_r[i_enqueue_src] & i_bank_awake) == i_bank_awake &&
          $countones(i_bank_awake) > 2;
      frame_banks_nxt[i_enqueue_src] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_banks_r <= '0;
    end else begin
      frame_banks_r <= frame_banks_nxt;
    end
  end

  // Cut-through writers with a copy refused or cut
  logic [NUM_PORTS-1:0] writer_cut;
  logic [NUM_PORTS-1:0] writer_cut_r;
  logic [NUM_BANKS-1:0] drain_started;
  logic                 drain_under_writer;

  assign drain_started = i_bank_draining & ~draining_r;

  always_comb begin
    drain_under_writer = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      writer_cut[port] = i_writer_state[port].active && (i_writer_state[port].cut != '0);
      if (i_writer_state[port].active && (drain_started & frame_banks_r[port]) != '0) begin
        drain_under_writer = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    writer_cut_r <= writer_cut;
  end

  // Drop reasons of the decided copies
  function automatic logic refused_for(drop_reason_e reason);
    logic found;
    found = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_decision_refused[port] && i_decision_reason[port] == reason) found = 1'b1;
    end
    return found;
  endfunction

  // Scrubber write-backs
  logic scrub_write;

  always_comb begin
    scrub_write = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (i_link_access_valid[bank] && i_link_access_kind[bank] == LINK_SCRUB_WRITE) scrub_write = 1'b1;
    end
  end

  // Corner cases of the requirements
  c_corner_discard_mid_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_discard_taken && i_discard_cells > cell_count_t'(1));

  c_corner_flush_beside_reader :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_remove && i_flush_remove_shared);

  c_corner_drain_under_writer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drain_under_writer);

  c_corner_list_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_list_rvalid & i_list_uncorrectable) != '0);

  c_corner_jumbo_every_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) jumbo_spans_awake);

  // Design review cases
  c_review_multicast_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_release_taken && !i_release_head_only);

  c_review_finish_forwarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_finish_forward);

  c_review_sweep_under_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_busy && i_release_taken);

  c_review_core_reset_mid_frame :
  cover property (@(posedge i_clk) $fell(i_rst_n) && $past(i_rx_tvalid != '0));

  c_review_backlog_refusal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_valid && i_enqueue_backlog && refused_for(
      DROP_BACKLOG
  ));

  c_review_two_bank_write_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_write_wait && $countones(i_bank_awake) == 2);

  // Bank power transitions
  c_power_wake :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_waking & ~waking_r) != '0);

  c_power_wake_complete :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (waking_r & ~i_bank_waking & i_bank_awake) != '0);

  c_power_drain_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_draining & ~draining_r) != '0);

  c_power_drain_return :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (draining_r & ~i_bank_draining & i_bank_awake & ~i_bank_shutdown) != '0);

  c_power_shutdown :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_shutdown & ~shutdown_r) != '0);

  c_power_light_sleep_entry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_light_sleep & ~light_sleep_r) != '0);

  c_power_light_sleep_exit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (light_sleep_r & ~i_bank_light_sleep & i_bank_awake) != '0);

  c_power_link_light_sleep_entry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_link_light_sleep & ~link_light_sleep_r) != '0);

  c_power_link_light_sleep_exit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (link_light_sleep_r & ~i_link_light_sleep & i_bank_awake) != '0);

  c_power_wake_by_free_pages :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wake_start && i_cause_low);

  c_power_wake_by_pressure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wake_start && i_cause_pressure);

  c_power_wake_by_empty_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wake_start && i_cause_request);

  // Settings, flush and copy pool
  c_commit_pending_applies :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) commit_pending_r && i_commit_applied);

  c_flush_meets_grant :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_start && grant[i_flush_queue / NUM_CLASSES] &&
      i_deq_class[i_flush_queue / NUM_CLASSES] == CLASS_W'(i_flush_queue % NUM_CLASSES));

  c_flush_meets_writer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_remove && i_flush_remove_bound);

  // Sweep, list cut and rebuild, scrubber
  c_sweep_frees :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_done && i_sweep_freed != '0);

  c_sweep_blocked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_blocked);

  c_rebuild_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rebuild_done != '0);

  c_walk_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_uncorrectable);

  c_scrub_write_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) scrub_write);

  // Admission outcomes
  c_refused_cut_through_copy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (writer_cut & ~writer_cut_r) != '0);

  c_drop_threshold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_valid && refused_for(DROP_THRESHOLD));

  c_drop_ingress_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_valid && refused_for(DROP_INGRESS_LIMIT));

  c_drop_backlog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_valid && refused_for(DROP_BACKLOG));

  c_drop_red :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_valid && refused_for(DROP_RED));

  // Grants in consecutive cycles, every port seen in one run
  c_back_to_back_every_port :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &back_to_back_seen_r);

endmodule

bind ism_top ism_tb_cover u_cover (
  .i_clk               (i_clk),
  .i_rst_n             (i_rst_n),
  .i_rx_tvalid         (i_rx_tvalid),
  .i_deq_valid         (i_deq_valid),
  .i_deq_class         (i_deq_class),
  .i_deq_ready         (o_deq_ready),
  .i_bank_awake        (bank_awake),
  .i_bank_waking       (bank_waking),
  .i_bank_draining     (bank_draining),
  .i_bank_shutdown     (bank_shutdown),
  .i_bank_light_sleep  (bank_light_sleep),
  .i_link_light_sleep  (link_light_sleep),
  .i_write_wait        (u_power.write_wait_r),
  .i_wake_start        (u_power.wake_start),
  .i_cause_low         (u_power.cause_low),
  .i_cause_pressure    (u_power.pressure_pending_r),
  .i_cause_request     (u_power.cause_request),
  .i_decision_valid    (decision_valid),
  .i_decision_refused  (decision_refused),
  .i_decision_reason   (decision_reason),
  .i_writer_state      (writer_state),
  .i_chain_valid       (chain_valid),
  .i_chain_next        (chain_next),
  .i_chain_tag         (chain_tag),
  .i_enqueue_fire      (enqueue_valid && enqueue_ready),
  .i_enqueue_src       (enqueue_frame.src_port),
  .i_discard_taken     (discard_valid && discard_ready),
  .i_discard_cells     (discard.cells),
  .i_enqueue_backlog   (enqueue_backlog),
  .i_commit_pending    (u_csr.u_settings.pending_r),
  .i_commit_applied    (u_csr.u_settings.apply),
  .i_flush_start       (flush_start),
  .i_flush_queue       (flush_queue),
  .i_flush_remove      (u_queue.flush_remove),
  .i_flush_remove_bound(u_queue.flush_lookup_bound),
  .i_flush_remove_shared(u_queue.flush_lookup_copy.shared),
  .i_release_taken     (release_valid && release_ready),
  .i_release_head_only (release_frame.head_only),
  .i_finish_forward    (u_queue.u_frame_state.u_readers_part.near_r[0]),
  .i_link_access_valid (link_access_valid),
  .i_link_access_kind  (link_access_kind),
  .i_list_uncorrectable(list_uncorrectable),
  .i_list_rvalid       (list_rvalid),
  .i_rebuild_done      (rebuild_done),
  .i_walk_uncorrectable((walk_link_rvalid & walk_link_uncorrectable) != '0),
  .i_sweep_busy        (sweep_busy),
  .i_sweep_done        (sweep_done),
  .i_sweep_blocked     (sweep_blocked),
  .i_sweep_freed       (sweep_freed)
);
