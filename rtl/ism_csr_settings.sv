// Shadow and active settings with the commit check

module ism_csr_settings
  import ism_pkg::*;
  import ism_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access, settings block
    input  logic        i_write,
    input  logic  [7:0] i_word,
    input  logic        i_active,
    input  word_t       i_wdata,
    input  logic  [3:0] i_strobe,
    output word_t       o_rdata,

    // Commit commands and state
    input  logic  i_apply,
    input  logic  i_cancel,
    output logic  o_locked,
    output word_t o_commit_status,
    output logic  o_refused,
    output logic  o_applied,

    // Shared use under the pending reservations
    input setting_t i_candidate_use,
    input logic     i_candidate_valid,

    // Settings to the datapath
    output settings_t                        o_settings,
    output admit_settings_t                  o_admit_settings,
    output setting_t                         o_shared_limit,
    output power_settings_t                  o_power_settings,
    output setting_t                         o_scrub_interval,
    output setting_t        [NUM_QUEUES-1:0] o_candidate_reservation
);

  localparam int SUM_W = SETTING_W + $clog2(NUM_QUEUES + 1);
  localparam int POOL_W = SUM_W + 1;
  localparam int CHECK_CYCLES = sum_levels(NUM_QUEUES) + 3;
  localparam int CHECK_COUNT_W = $clog2(CHECK_CYCLES + 1);
  localparam int MIN_AWAKE_LIMIT = 2;
  localparam int SPEED_LIMIT = 4;

  // Read one word of a settings copy
  function automatic word_t read_setting(csr_settings_t settings, logic [7:0] word);
    word_t data;
    class_profile_t profile;
    data = '0;
    if (word < 8'(SETTING_SHARED_SIZE)) begin
      if (32'(word) < NUM_CLASSES) begin
        profile = settings.admit.class_profile[class_t'(word)];
        data = {
          20'b0,
          profile.yellow_shift,
          profile.green_shift,
          2'b0,
          profile.overflow,
          profile.scheduled
        };
      end
    end else if (word[7]) begin
      // Compare every queue and port, so that no index passes the end of its array, and OR the
      // one matching word in, which keeps the read a balanced tree
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        data |= (word[6:0] == 7'(queue)) ? 32'(settings.admit.reservation[queue]) : '0;
      end
    end else if (word[7:4] == 4'(SETTING_PORT >> 4)) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        data |= (word[3:0] == 4'(port)) ?
            {13'b0, settings.port_speed[port], 2'b0, settings.port_max_length[port]} : '0;
      end
    end else if (word[7:4] == 4'(SETTING_INGRESS_LIMIT >> 4)) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        data |= (word[3:0] == 4'(port)) ? 32'(settings.admit.ingress_limit[port]) : '0;
      end
    end else begin
      case (32'(word))
        SETTING_SHARED_SIZE: data = 32'(settings.admit.shared_size);
        SETTING_ENQUEUE_BACKLOG: data = 32'(settings.enqueue_backlog_mark);
        SETTING_RECLAIM_SHARE: data = 32'(settings.reclaim_share);
        SETTING_SCRUB_INTERVAL: data = 32'(settings.scrub_interval);
        SETTING_LIGHT_SLEEP_IDLE: data = 32'(settings.light_sleep_idle);
        SETTING_MIN_AWAKE: data = 32'(settings.power.min_awake);
        SETTING_WAKE_MARK: data = 32'(settings.power.wake_mark);
        SETTING_DRAIN_MARK: data = 32'(settings.power.drain_mark);
        SETTING_DWELL: data = 32'(settings.power.dwell);
        SETTING_WAKE_LATENCY: data = 32'(settings.power.wake_latency);
        SETTING_PRESSURE: data = {settings.power.pressure_window, settings.power.pressure_limit};
        default: data = '0;
      endcase
    end
    return data;
  endfunction

  // Write one word of a settings copy, byte lanes merged with its current value
  function automatic csr_settings_t write_setting(csr_settings_t settings, logic [7:0] word,
                                                  word_t wdata, logic [3:0] strobe);
    csr_settings_t next;
    word_t mask;
    word_t merged;
    next   = settings;
    mask   = lane_mask(strobe);
    merged = (read_setting(settings, word) & ~mask) | (wdata & mask);
    if (word < 8'(SETTING_SHARED_SIZE)) begin
      if (32'(word) < NUM_CLASSES) begin
        next.admit.class_profile[class_t'(word)] = {
          merged[0], merged[1], merged[7:4], merged[11:8]
        };
      end
    end else if (word[7]) begin
      if (32'(word[6:0]) < NUM_QUEUES) begin
        next.admit.reservation[queue_t'(word[6:0])] = merged[15:0];
      end
    end else if (word[7:4] == 4'(SETTING_PORT >> 4)) begin
      if (32'(word[3:0]) < NUM_PORTS) begin
        next.port_max_length[port_t'(word[3:0])] = merged[LEN_W-1:0];
        next.port_speed[port_t'(word[3:0])] = merged[18:16];
      end
    end else if (word[7:4] == 4'(SETTING_INGRESS_LIMIT >> 4)) begin
      if (32'(word[3:0]) < NUM_PORTS) begin
        next.admit.ingress_limit[port_t'(word[3:0])] = merged[15:0];
      end
    end else begin
      case (32'(word))
        SETTING_SHARED_SIZE: next.admit.shared_size = merged[15:0];
        SETTING_ENQUEUE_BACKLOG: next.enqueue_backlog_mark = merged[7:0];
        SETTING_RECLAIM_SHARE: next.reclaim_share = merged[7:0];
        SETTING_SCRUB_INTERVAL: next.scrub_interval = merged[15:0];
        SETTING_LIGHT_SLEEP_IDLE: next.light_sleep_idle = merged[15:0];
        SETTING_MIN_AWAKE: next.power.min_awake = merged[4:0];
        SETTING_WAKE_MARK: next.power.wake_mark = merged[15:0];
        SETTING_DRAIN_MARK: next.power.drain_mark = merged[15:0];
        SETTING_DWELL: next.power.dwell = merged[23:0];
        SETTING_WAKE_LATENCY: next.power.wake_latency = merged[15:0];
        SETTING_PRESSURE: begin
          next.power.pressure_window = merged[31:16];
          next.power.pressure_limit  = merged[15:0];
        end
        default: next = settings;
      endcase
    end
    return next;
  endfunction

  function automatic logic shift_bad(alpha_shift_t shift);
    return shift < SHIFT_W'(ALPHA_SHIFT_MIN) || shift > SHIFT_W'(ALPHA_SHIFT_MAX);
  endfunction

  // Settings copies
  csr_settings_t shadow_r;
  csr_settings_t shadow_nxt;
  csr_settings_t active_r;
  csr_settings_t active_nxt;
  word_t         rdata_r;

  always_comb begin
    shadow_nxt = shadow_r;
    if (i_write) begin
      shadow_nxt = write_setting(shadow_r, i_word, i_wdata, i_strobe);
    end
  end

  // Register the read word of either copy
  always_ff @(posedge i_clk) begin
    rdata_r <= i_active ? read_setting(active_r, i_word) : read_setting(shadow_r, i_word);
  end

  assign o_rdata = rdata_r;

  // Reservation sum, recomputed every cycle
  logic [SUM_W-1:0] reservation_sum;

  ism_csr_sum #(
      .COUNT(NUM_QUEUES),
      .WIDTH(SETTING_W),
      .SUM_W(SUM_W)
  ) u_reservation_sum (
      .i_clk  (i_clk),
      .i_value(shadow_r.admit.reservation),
      .o_sum  (reservation_sum)
  );

  // Check the shadow settings, one register stage behind them
  logic [REASON_W-1:0] reasons_r;
  logic [REASON_W-1:0] reasons_nxt;
  logic                pool_bad_r;
  logic                reserve_bad_r;
  logic                alpha_bad_r;
  logic                port_bad_r;
  logic                power_bad_r;
  logic                reserve_bad;
  logic                alpha_bad;
  logic                port_bad;
  logic                power_bad;
  logic [  POOL_W-1:0] pool_total;

  assign pool_total = POOL_W'(reservation_sum) + POOL_W'(shadow_r.admit.shared_size) + POOL_W'(COMMIT_MARGIN);

  always_comb begin
    reserve_bad = 1'b0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (!shadow_r.admit.class_profile[queue%NUM_CLASSES].scheduled
          && shadow_r.admit.reservation[queue] != '0) begin
        reserve_bad = 1'b1;
      end
    end
    alpha_bad = 1'b0;
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      if (shift_bad(
              shadow_r.admit.class_profile[class_id].green_shift
          ) || shift_bad(
              shadow_r.admit.class_profile[class_id].yellow_shift
          )) begin
        alpha_bad = 1'b1;
      end
    end
    port_bad = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (shadow_r.port_max_length[port] == '0 || 32'(shadow_r.port_speed[port]) > SPEED_LIMIT) begin
        port_bad = 1'b1;
      end
    end
    power_bad = 32'(shadow_r.power.min_awake) < MIN_AWAKE_LIMIT
        || 32'(shadow_r.power.min_awake) > NUM_BANKS
        || shadow_r.power.drain_mark <= shadow_r.power.wake_mark
        || shadow_r.power.pressure_window < shadow_r.power.pressure_limit
        || shadow_r.reclaim_share == '0;
  end

  always_ff @(posedge i_clk) begin
    pool_bad_r    <= pool_total > POOL_W'(NUM_PAGES);
    reserve_bad_r <= reserve_bad;
    alpha_bad_r   <= alpha_bad;
    port_bad_r    <= port_bad;
    power_bad_r   <= power_bad;
  end

  // Mark the queues whose reservation the shadow copy lowers
  logic [NUM_QUEUES-1:0] lowered_r;

  always_ff @(posedge i_clk) begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      lowered_r[queue] <= shadow_r.admit.reservation[queue] < active_r.admit.reservation[queue];
    end
  end

  // Commit state
  logic                     busy_r;
  logic                     busy_nxt;
  logic                     pending_r;
  logic                     pending_nxt;
  logic                     refused_r;
  logic                     refused_nxt;
  logic [             15:0] applied_count_r;
  logic [             15:0] applied_count_nxt;
  logic [CHECK_COUNT_W-1:0] check_count_r;
  logic [CHECK_COUNT_W-1:0] check_count_nxt;
  logic                     check_done;
  logic [     REASON_W-1:0] check_reasons;
  logic                     lowers_shared;
  logic                     lowers_reservation;
  logic                     scan_seen_r;
  logic                     scan_seen_nxt;
  logic                     use_fits;
  logic                     apply;
  logic                     refuse;

  assign check_done = busy_r && check_count_r == '0;
  assign lowers_shared = shadow_r.admit.shared_size < active_r.admit.shared_size;
  assign lowers_reservation = lowered_r != '0;

  // The first report while pending can come from a pass that read the reservations before the APPLY
  // write, so only a later report may apply the commit
  assign scan_seen_nxt = pending_r && (scan_seen_r || i_candidate_valid);
  assign use_fits = scan_seen_r && i_candidate_valid && i_candidate_use <= shadow_r.admit.shared_size;

  always_comb begin
    check_reasons = '0;
    check_reasons[REASON_POOL] = pool_bad_r;
    check_reasons[REASON_RESERVE] = reserve_bad_r;
    check_reasons[REASON_ALPHA] = alpha_bad_r;
    check_reasons[REASON_PORT] = port_bad_r;
    check_reasons[REASON_POWER] = power_bad_r;
  end

  always_comb begin
    busy_nxt = busy_r;
    pending_nxt = pending_r;
    refused_nxt = refused_r;
    reasons_nxt = reasons_r;
    applied_count_nxt = applied_count_r;
    check_count_nxt = check_count_r;
    apply = 1'b0;
    refuse = 1'b0;

    // Start a check, or refuse an APPLY that comes while one is in progress
    if (i_apply) begin
      refused_nxt = 1'b0;
      reasons_nxt = '0;
      if (busy_r || pending_r) begin
        refused_nxt = 1'b1;
        reasons_nxt[REASON_BUSY] = 1'b1;
        refuse = 1'b1;
      end else begin
        busy_nxt = 1'b1;
        check_count_nxt = CHECK_COUNT_W'(CHECK_CYCLES);
      end
    end

    // Count down while the sum and the checks settle on the frozen shadow copy
    if (busy_r && !check_done) begin
      check_count_nxt = check_count_r - CHECK_COUNT_W'(1);
    end

    // Decide; an R_BUSY refusal during the check stays with the check's own reasons
    if (check_done) begin
      busy_nxt = 1'b0;
      if (check_reasons != '0) begin
        refused_nxt = 1'b1;
        reasons_nxt = reasons_nxt | check_reasons;
        refuse = 1'b1;
      end else if (lowers_shared || lowers_reservation) begin
        pending_nxt = 1'b1;
      end else begin
        apply = 1'b1;
      end
    end

    // Apply a pending commit once the shared use fits the new size, unless cancelled now
    if (pending_r) begin
      if (i_cancel) begin
        pending_nxt = 1'b0;
      end else if (use_fits) begin
        pending_nxt = 1'b0;
        apply = 1'b1;
      end
    end

    if (apply) begin
      applied_count_nxt = applied_count_r + 16'd1;
    end
  end

  always_comb begin
    active_nxt = active_r;
    if (apply) begin
      active_nxt = shadow_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r        <= reset_csr_settings();
      active_r        <= reset_csr_settings();
      busy_r          <= 1'b0;
      pending_r       <= 1'b0;
      refused_r       <= 1'b0;
      reasons_r       <= '0;
      applied_count_r <= '0;
      check_count_r   <= '0;
      scan_seen_r     <= 1'b0;
    end else begin
      shadow_r        <= shadow_nxt;
      active_r        <= active_nxt;
      busy_r          <= busy_nxt;
      pending_r       <= pending_nxt;
      refused_r       <= refused_nxt;
      reasons_r       <= reasons_nxt;
      applied_count_r <= applied_count_nxt;
      check_count_r   <= check_count_nxt;
      scan_seen_r     <= scan_seen_nxt;
    end
  end

  assign o_locked = busy_r || pending_r;
  assign o_refused = refuse;
  assign o_applied = apply;
  assign o_commit_status = {applied_count_r, 2'b0, reasons_r, 5'b0, refused_r, pending_r, busy_r};

  // Active settings to the datapath
  always_comb begin
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      o_settings.class_scheduled[class_id] = active_r.admit.class_profile[class_id].scheduled;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_settings.port_max_length[port] = active_r.port_max_length[port];
      o_settings.port_speed[port] = speed_e'(active_r.port_speed[port]);
    end
    o_settings.enqueue_backlog_mark = active_r.enqueue_backlog_mark;
    o_settings.reclaim_share = active_r.reclaim_share;
    o_settings.light_sleep_idle = active_r.light_sleep_idle;
  end

  // Admit shared cells under the smaller size while a commit that lowers it is pending
  // The limit is formed from the next state of both copies and sent from a register, so the
  // admission threshold's subtraction starts at a register. It changes in the same cycle as
  // the copies and the pending flag.
  setting_t shared_limit_r;
  setting_t shared_limit_nxt;

  assign shared_limit_nxt = pending_nxt && (shadow_nxt.admit.shared_size < active_nxt.admit.shared_size) ?
      shadow_nxt.admit.shared_size : active_nxt.admit.shared_size;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shared_limit_r <= reset_csr_settings().admit.shared_size;
    end else begin
      shared_limit_r <= shared_limit_nxt;
    end
  end

  assign o_shared_limit = shared_limit_r;

  // Hold each queue to the smaller of its two reservations while a commit is pending. A queue that
  // kept its old, larger reservation would go on taking cells that are shared use under the new one,
  // so the recomputed use might never fall, or rise between its report and the apply.
  always_comb begin
    o_admit_settings = active_r.admit;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (pending_r && lowered_r[queue]) begin
        o_admit_settings.reservation[queue] = shadow_r.admit.reservation[queue];
      end
    end
  end

  assign o_power_settings = active_r.power;
  assign o_scrub_interval = active_r.scrub_interval;
  assign o_candidate_reservation = shadow_r.admit.reservation;

  // Assertions
`ifndef SYNTHESIS
  logic                  checks_on;
  logic [NUM_QUEUES-1:0] lowered_now;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      lowered_now[queue] = shadow_r.admit.reservation[queue] < active_r.admit.reservation[queue];
    end
  end

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_busy_or_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !(busy_r && pending_r))
  else $error("%m: commit both checking and pending");

  a_pending_lowers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      pending_r |-> lowers_shared || lowers_reservation)
  else $error("%m: pending commit that lowers neither the shared size nor a reservation");

  a_pending_applies_fitting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      pending_r && apply |-> i_candidate_use <= shadow_r.admit.shared_size)
  else $error("%m: pending commit applied with the recomputed use above the new size");

  a_held_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      pending_r |-> lowered_r == lowered_now)
  else $error("%m: lowered reservations out of step with the pending commit");

  a_shadow_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_locked |-> !i_write)
  else $error("%m: shadow setting written while a commit is in progress");

  a_active_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      apply |-> check_reasons == '0)
  else $error("%m: commit applied with a failed check");

  a_shared_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_shared_limit == (pending_r && lowers_shared ? shadow_r.admit.shared_size : active_r.admit.shared_size))
  else $error("%m: registered shared limit differs from the pending and active sizes");
`endif

endmodule
