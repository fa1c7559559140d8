// Pending commit proof harness

module ism_commit_formal
  import ism_pkg::*;
  import ism_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Environment choices of the settings
    input logic           i_write,
    input logic     [7:0] i_word,
    input logic           i_active,
    input word_t          i_wdata,
    input logic     [3:0] i_strobe,
    input logic           i_apply,
    input logic           i_cancel,
    input setting_t       i_candidate_use,
    input logic           i_candidate_valid,

    // Environment choices of the candidate scan
    input setting_t [  NUM_QUEUES-1:0] i_queue_depth,
    input setting_t [  NUM_QUEUES-1:0] i_reservation,
    input logic     [PAGE_COUNT_W-1:0] i_uncharged
);

  localparam int USE_W = SETTING_W + QUEUE_W + 1;
  localparam int STABLE_W = 8;

  // A pass samples one queue a cycle and reports two cycles after its last sample
  localparam int SCAN_WINDOW = NUM_QUEUES + 3;

  // Settings, with the candidate use taken from free inputs
  word_t                            rdata;
  logic                             locked;
  word_t                            commit_status;
  logic                             refused;
  logic                             applied;
  settings_t                        settings;
  admit_settings_t                  admit_settings;
  setting_t                         shared_limit;
  power_settings_t                  power_settings;
  setting_t                         scrub_interval;
  setting_t        [NUM_QUEUES-1:0] candidate_reservation;

  ism_csr_settings u_settings (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_write                (i_write),
      .i_word                 (i_word),
      .i_active               (i_active),
      .i_wdata                (i_wdata),
      .i_strobe               (i_strobe),
      .o_rdata                (rdata),
      .i_apply                (i_apply),
      .i_cancel               (i_cancel),
      .o_locked               (locked),
      .o_commit_status        (commit_status),
      .o_refused              (refused),
      .o_applied              (applied),
      .i_candidate_use        (i_candidate_use),
      .i_candidate_valid      (i_candidate_valid),
      .o_settings             (settings),
      .o_admit_settings       (admit_settings),
      .o_shared_limit         (shared_limit),
      .o_power_settings       (power_settings),
      .o_scrub_interval       (scrub_interval),
      .o_candidate_reservation(candidate_reservation)
  );

  // Candidate scan on its own inputs
  setting_t candidate_use;
  logic     candidate_valid;

  ism_admit_candidate u_candidate (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_queue_depth          (i_queue_depth),
      .i_candidate_reservation(i_reservation),
      .i_uncharged            (i_uncharged),
      .o_candidate_use        (candidate_use),
      .o_candidate_valid      (candidate_valid)
  );

  // Settings copies and the rule a pending commit admits under
  setting_t                  old_size;
  setting_t                  new_size;
  logic     [NUM_QUEUES-1:0] lowered;
  logic                      pending;
  logic                      limit_ok;
  logic                      held_ok;

  assign old_size = u_settings.active_r.admit.shared_size;
  assign new_size = u_settings.shadow_r.admit.shared_size;
  assign pending  = commit_status[1];

  always_comb begin
    held_ok = 1'b1;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      lowered[queue] = u_settings.shadow_r.admit.reservation[queue] <
          u_settings.active_r.admit.reservation[queue];
      if (admit_settings.reservation[queue] != ((pending && lowered[queue]) ?
          u_settings.shadow_r.admit.reservation[queue] : u_settings.active_r.admit.reservation[queue])) begin
        held_ok = 1'b0;
      end
    end
  end

  assign limit_ok = shared_limit == ((pending && new_size < old_size) ? new_size : old_size);

  // Note the reports seen while pending, since the first may come from a pass begun before the APPLY
  logic report_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !pending) begin
      report_seen_r <= 1'b0;
    end else if (i_candidate_valid) begin
      report_seen_r <= 1'b1;
    end
  end

  // A pending commit applies on a later report whose use fits the new size, and on no other
  logic fits;
  logic apply_ok;
  logic fit_ok;

  assign fits = report_seen_r && i_candidate_valid && (i_candidate_use <= new_size);
  assign apply_ok = !(pending && !i_cancel && fits) || applied;
  assign fit_ok = !(pending && applied) || fits;

  // Shared use of this cycle's depths
  logic     [USE_W-1:0] use_sum;
  setting_t             use_now;

  always_comb begin
    use_sum = USE_W'(i_uncharged);
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (i_queue_depth[queue] > i_reservation[queue]) begin
        use_sum += USE_W'(i_queue_depth[queue] - i_reservation[queue]);
      end
    end
    use_now = (use_sum > USE_W'({SETTING_W{1'b1}})) ? '1 : setting_t'(use_sum);
  end

  // Count the cycles the scan inputs have held, and the cycles since the last report
  setting_t [  NUM_QUEUES-1:0] depth_r;
  setting_t [  NUM_QUEUES-1:0] reservation_r;
  logic     [PAGE_COUNT_W-1:0] uncharged_r;
  logic     [    STABLE_W-1:0] stable_r;
  logic     [    STABLE_W-1:0] since_valid_r;
  logic                        held;

  assign held = (i_queue_depth == depth_r) && (i_reservation == reservation_r) &&
      (i_uncharged == uncharged_r);

  always_ff @(posedge i_clk) begin
    depth_r       <= i_queue_depth;
    reservation_r <= i_reservation;
    uncharged_r   <= i_uncharged;
    if (!i_rst_n) begin
      stable_r      <= '0;
      since_valid_r <= '0;
    end else begin
      if (!held) begin
        stable_r <= '0;
      end else if (stable_r != '1) begin
        stable_r <= stable_r + STABLE_W'(1);
      end
      if (candidate_valid) begin
        since_valid_r <= '0;
      end else if (since_valid_r != '1) begin
        since_valid_r <= since_valid_r + STABLE_W'(1);
      end
    end
  end

  // The first report comes a pass and two cycles after reset
  logic scan_started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_started_r <= 1'b0;
    end else if (candidate_valid) begin
      scan_started_r <= 1'b1;
    end
  end

  // A report comes every pass, and one made after a whole pass of held inputs carries their use
  logic period_ok;
  logic use_ok;
  logic state_ok;

  assign period_ok = !scan_started_r || (since_valid_r < STABLE_W'(NUM_QUEUES));
  assign use_ok = !candidate_valid || !held || (stable_r < STABLE_W'(SCAN_WINDOW - 1)) ||
      (candidate_use == use_now);

  // Strengthen the induction: a pending commit lowers the size or a reservation, its marks of the
  // lowered reservations are current, and the scan is in step
  assign state_ok = (!u_settings.pending_r || u_settings.lowers_shared || (lowered != '0)) &&
      (!u_settings.pending_r || (u_settings.lowered_r == lowered)) &&
      (u_settings.scan_seen_r == report_seen_r) &&
      !(u_settings.pending_r && u_settings.busy_r) &&
      (!u_candidate.sample_last_r || (u_candidate.index_r == '0)) &&
      (!u_candidate.term_last_r || (u_candidate.index_r == queue_t'(1 % NUM_QUEUES))) &&
      (!u_candidate.valid_r || (u_candidate.index_r == queue_t'(2 % NUM_QUEUES)));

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

  // Assertions
`ifdef FORMAL
  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end

    // The register bridge refuses a settings write while a commit is checked or pending
    assume (!(locked && i_write));
  end

  always_comb begin
    if (checks_on) begin
      c_pending : cover (pending);
      c_applied_pending : cover (applied && pending);
      c_pending_move : cover (pending && (new_size >= old_size));
      c_applied_move : cover (applied && pending && (new_size >= old_size));
      c_use_held : cover (candidate_valid && held && (stable_r == STABLE_W'(SCAN_WINDOW - 1)));
    end
  end

  always_comb begin
    if (checks_on) begin
      a_commit_applies : assert (apply_ok);
      a_commit_fits : assert (fit_ok);
      a_held_reservation : assert (held_ok);
      a_held_limit : assert (limit_ok);
      a_commit_state : assert (state_ok);
      a_candidate_use : assert (use_ok);
      a_candidate_period : assert (period_ok);
    end
  end
`else
  // Same checks as concurrent assertions for the simulator
  a_commit_applies_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) apply_ok)
  else $error("%m: pending commit not applied at use %0d under %0d", i_candidate_use, new_size);

  a_commit_fits_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) fit_ok)
  else $error("%m: pending commit applied at use %0d over %0d", i_candidate_use, new_size);

  a_held_reservation_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) held_ok)
  else $error("%m: reservation to admission is not the smaller one while pending");

  a_held_limit_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) limit_ok)
  else $error("%m: shared limit %0d with sizes %0d and %0d", shared_limit, old_size, new_size);

  a_commit_state_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) state_ok)
  else $error("%m: commit or candidate scan state out of step");

  a_candidate_use_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) use_ok)
  else $error("%m: candidate use %0d after held inputs, expected %0d", candidate_use, use_now);

  a_candidate_period_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) period_ok)
  else $error("%m: no candidate use for %0d cycles", since_valid_r);
`endif

endmodule
