// Bank power manager

module ism_power
  import ism_pkg::*;
#(
    localparam int STATE_W = 2,
    localparam int AWAKE_COUNT_W = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input power_settings_t i_settings,

    // Allocator and bank status
    input logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] i_bank_free_count,
    input logic [NUM_BANKS-1:0] i_data_busy,
    input logic [NUM_BANKS-1:0] i_link_busy,
    input logic [NUM_BANKS-1:0] i_list_busy,

    // Page waits of the write pipeline
    input logic i_alloc_stall,
    input logic i_alloc_wake,
    input logic [NUM_BANKS-1:0] i_alloc_available,
    input logic i_alloc_exhausted,

    // Power state
    output logic [NUM_BANKS-1:0] o_bank_awake,
    output logic [NUM_BANKS-1:0] o_bank_draining,
    output logic [NUM_BANKS-1:0] o_bank_drain_start,
    output logic [NUM_BANKS-1:0] o_bank_waking,
    output logic [NUM_BANKS-1:0] o_bank_shutdown,
    output logic [NUM_BANKS-1:0] o_bank_on,
    output logic [NUM_BANKS-1:0] o_bank_restart,
    output logic [NUM_BANKS-1:0][STATE_W-1:0] o_bank_state,

    // Write waits of the data banks
    output logic [NUM_BANKS-1:0] o_bank_write_wait
);

  localparam int MIN_AWAKE_FLOOR = 2;
  localparam int GROUP_SIZE = 4;
  localparam int NUM_GROUPS = (NUM_BANKS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int GROUP_SUM_W = BANK_COUNT_W + $clog2(GROUP_SIZE);
  localparam int SUM_W = PAGE_COUNT_W > SETTING_W ? PAGE_COUNT_W : SETTING_W;
  localparam int DWELL_W = 24;
  localparam int WINDOW_W = SETTING_W + 1;

  // Group sum, total and compare registers between the free counts and a decision
  localparam int SUM_STAGES = 3;
  localparam int SETTLE_W = $clog2(SUM_STAGES + 1);

  typedef enum logic [STATE_W-1:0] {
    POWER_OFF      = 2'd0,
    POWER_WAKING   = 2'd1,
    POWER_AWAKE    = 2'd2,
    POWER_DRAINING = 2'd3
  } power_state_e;

  typedef logic [NUM_BANKS-1:0] bank_mask_t;
  typedef logic [AWAKE_COUNT_W-1:0] awake_count_t;
  typedef logic [GROUP_SUM_W-1:0] group_sum_t;
  typedef logic [SUM_W-1:0] sum_t;

  // Bank power state
  awake_count_t                  awake_count_r;
  awake_count_t                  awake_count_nxt;
  bank_mask_t                    awake_r;
  bank_mask_t                    awake_nxt;
  bank_mask_t                    draining_r;
  bank_mask_t                    draining_nxt;
  bank_mask_t                    waking_r;
  bank_mask_t                    waking_nxt;
  bank_mask_t                    shutdown_r;
  bank_mask_t                    shutdown_nxt;
  bank_mask_t                    restart_r;
  bank_mask_t                    restart_nxt;
  setting_t                      wake_timer_r;
  setting_t                      wake_timer_nxt;

  // Free-page sums
  group_sum_t   [NUM_GROUPS-1:0] alloc_group_r;
  group_sum_t   [NUM_GROUPS-1:0] alloc_group_nxt;
  group_sum_t   [NUM_GROUPS-1:0] below_group_r;
  group_sum_t   [NUM_GROUPS-1:0] below_group_nxt;
  sum_t                          alloc_sum_r;
  sum_t                          alloc_sum_nxt;
  sum_t                          below_sum_r;
  sum_t                          below_sum_nxt;
  logic                          below_wake_r;
  logic                          above_drain_r;
  logic         [  SETTLE_W-1:0] settle_r;
  logic         [  SETTLE_W-1:0] settle_nxt;

  // Pressure window
  setting_t                      window_position_r;
  setting_t                      window_position_nxt;
  setting_t                      pressure_count_r;
  setting_t                      pressure_count_nxt;
  logic                          pressure_pending_r;
  logic                          pressure_pending_nxt;
  logic                          write_wait_r;
  logic                          pressure_wait_r;
  logic                          page_wake_r;
  logic                          wake_request_r;
  bank_mask_t                    bank_busy;

  // Dwell
  logic         [   DWELL_W-1:0] dwell_count_r;
  logic         [   DWELL_W-1:0] dwell_count_nxt;

  // Decisions
  awake_count_t                  min_awake;
  bank_mask_t                    top_bank;
  bank_mask_t                    next_bank;
  bank_mask_t                    alloc_mask;
  bank_mask_t                    below_mask;
  bank_mask_t                    bank_empty;
  logic                          waking_any;
  logic                          draining_any;
  logic                          sums_valid;
  setting_t                      pressure_quarter;
  logic                          window_end;
  logic                          pressure_hit;
  logic                          pressure_quiet;
  logic                          cause_floor;
  logic                          cause_low;
  logic                          cause_request;
  logic                          wake_cause;
  logic                          undrain;
  logic                          wake_start;
  logic                          wake_now;
  logic                          wake_complete;
  logic                          drain_hold;
  logic                          drain_start;
  logic                          bank_off;
  logic                          power_change;

  // Clamp the minimum awake count to the build
  always_comb begin
    min_awake = i_settings.min_awake;
    if (i_settings.min_awake < AWAKE_COUNT_W'(MIN_AWAKE_FLOOR)) begin
      min_awake = AWAKE_COUNT_W'(MIN_AWAKE_FLOOR);
    end else if (i_settings.min_awake > AWAKE_COUNT_W'(NUM_BANKS)) begin
      min_awake = AWAKE_COUNT_W'(NUM_BANKS);
    end
  end

  // Find the highest awake bank and the one above it
  assign top_bank     = awake_r & ~(awake_r >> 1);
  assign next_bank    = ~awake_r & ((awake_r << 1) | bank_mask_t'(1));
  assign waking_any   = (waking_r != '0);
  assign draining_any = (draining_r != '0);

  // Mask the counts for the allocation set and for the banks below the highest
  assign alloc_mask   = awake_r & ~draining_r;
  assign below_mask   = awake_r >> 1;

  // Add the free counts in groups of four, then the groups, one register stage each
  always_comb begin
    alloc_group_nxt = '0;
    below_group_nxt = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (alloc_mask[bank]) begin
        alloc_group_nxt[bank/GROUP_SIZE] += GROUP_SUM_W'(i_bank_free_count[bank]);
      end
      if (below_mask[bank]) begin
        below_group_nxt[bank/GROUP_SIZE] += GROUP_SUM_W'(i_bank_free_count[bank]);
      end
    end
  end

  // Add the groups
  always_comb begin
    alloc_sum_nxt = '0;
    below_sum_nxt = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      alloc_sum_nxt += SUM_W'(alloc_group_r[group]);
      below_sum_nxt += SUM_W'(below_group_r[group]);
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_group_r <= alloc_group_nxt;
    below_group_r <= below_group_nxt;
    alloc_sum_r   <= alloc_sum_nxt;
    below_sum_r   <= below_sum_nxt;
  end

  // Compare the sums with the marks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      below_wake_r  <= 1'b0;
      above_drain_r <= 1'b0;
    end else begin
      below_wake_r  <= alloc_sum_r < SUM_W'(i_settings.wake_mark);
      above_drain_r <= below_sum_r > SUM_W'(i_settings.drain_mark);
    end
  end

  // Hold off the sum decisions until the sums show the current masks
  assign sums_valid = (settle_r == '0);

  always_comb begin
    settle_nxt = sums_valid ? settle_r : settle_r - SETTLE_W'(1);
    if (power_change) begin
      settle_nxt = SETTLE_W'(SUM_STAGES);
    end
  end

  // Split the page waits: a wait with no free page in the allocation set asks for a wake, and a
  // wait for a free bank slot counts as pressure. A wait for the chosen bank's light-sleep wake
  // holds the writes like any other but is no pressure, as the bank is idle. A wait while the
  // caches are only briefly empty is neither.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_wait_r    <= 1'b0;
      pressure_wait_r <= 1'b0;
      page_wake_r     <= 1'b0;
    end else begin
      write_wait_r    <= i_alloc_stall && (i_alloc_available != '0);
      pressure_wait_r <= i_alloc_stall && (i_alloc_available != '0) && !i_alloc_wake;
      page_wake_r     <= i_alloc_stall && i_alloc_exhausted;
    end
  end

  // Merge the pending accesses of the data, link and free-list memories
  assign bank_busy = i_data_busy | i_link_busy | i_list_busy;

  // Count waits over the pressure window; compare without the add to keep the path short
  assign pressure_quarter = i_settings.pressure_limit >> 2;
  assign window_end = ({1'b0, window_position_r} + WINDOW_W'(1)) >=
      {1'b0, i_settings.pressure_window};
  assign pressure_hit = (pressure_count_r > i_settings.pressure_limit) ||
      ((pressure_count_r == i_settings.pressure_limit) && pressure_wait_r);
  assign pressure_quiet = (pressure_count_r < pressure_quarter) ||
      ((pressure_count_r == pressure_quarter) && !pressure_wait_r);

  always_comb begin
    window_position_nxt  = window_position_r + setting_t'(1);
    pressure_count_nxt   = pressure_count_r + setting_t'(pressure_wait_r);
    pressure_pending_nxt = pressure_hit || (pressure_pending_r && !window_end);
    if (window_end) begin
      window_position_nxt = '0;
      pressure_count_nxt  = '0;
    end
    if (power_change) begin
      window_position_nxt  = '0;
      pressure_count_nxt   = '0;
      pressure_pending_nxt = 1'b0;
    end
  end

  // Wake causes; the floor also covers a raised minimum while the top bank drains
  assign cause_floor = (awake_count_r < min_awake) || (draining_any && (awake_count_r <= min_awake));
  assign cause_low = sums_valid && below_wake_r;
  // Take a request only once the sums have settled, so that the empty cache of a bank that has
  // just woken or returned does not wake the next bank as well
  assign cause_request = sums_valid && wake_request_r;
  assign wake_cause = cause_floor || cause_low || cause_request || pressure_pending_r;

  // Return a draining bank to service before waking a new one
  assign undrain = wake_cause && draining_any;
  assign wake_start = wake_cause && !waking_any && !draining_any &&
      (awake_count_r < AWAKE_COUNT_W'(NUM_BANKS));
  assign wake_now = wake_start && (i_settings.wake_latency == '0);
  assign wake_complete = waking_any && (wake_timer_r == '0);

  // Drain after the dwell of low use
  assign drain_hold = sums_valid && above_drain_r && pressure_quiet &&
      (awake_count_r > min_awake) && !waking_any && !draining_any && !wake_cause;
  assign drain_start = drain_hold && (dwell_count_r >= i_settings.dwell);

  always_comb begin
    dwell_count_nxt = '0;
    if (drain_hold && !drain_start) begin
      dwell_count_nxt = dwell_count_r + DWELL_W'(dwell_count_r != '1);
    end
  end

  // Shut the draining bank down once every page is free and nothing is pending
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_empty[bank] = (i_bank_free_count[bank] == BANK_COUNT_W'(PAGES_PER_BANK)) &&
          !bank_busy[bank];
    end
  end

  assign bank_off = ((draining_r & bank_empty) != '0) && !wake_cause;

  assign power_change = wake_start || wake_complete || undrain || drain_start || bank_off;

  // Next bank state
  always_comb begin
    awake_count_nxt = awake_count_r;
    awake_nxt = awake_r;
    draining_nxt = draining_r;
    waking_nxt = waking_r;
    restart_nxt = '0;
    wake_timer_nxt = wake_timer_r - setting_t'(waking_any);

    if (wake_start) begin
      if (wake_now) begin
        awake_nxt = awake_r | next_bank;
        awake_count_nxt = awake_count_r + AWAKE_COUNT_W'(1);
      end else begin
        waking_nxt = next_bank;
        wake_timer_nxt = i_settings.wake_latency - setting_t'(1);
      end
    end

    if (wake_complete) begin
      awake_nxt = awake_r | waking_r;
      waking_nxt = '0;
      awake_count_nxt = awake_count_r + AWAKE_COUNT_W'(1);
    end

    if (undrain) begin
      draining_nxt = '0;
    end

    if (drain_start) begin
      draining_nxt = top_bank;
    end

    if (bank_off) begin
      awake_nxt = awake_r & ~draining_r;
      draining_nxt = '0;
      restart_nxt = draining_r;
      awake_count_nxt = awake_count_r - AWAKE_COUNT_W'(1);
    end

    shutdown_nxt = ~(awake_nxt | waking_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awake_count_r <= min_awake;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        awake_r[bank] <= (AWAKE_COUNT_W'(bank) < min_awake);
        shutdown_r[bank] <= (AWAKE_COUNT_W'(bank) >= min_awake);
      end
      draining_r <= '0;
      waking_r <= '0;
      restart_r <= '0;
      wake_timer_r <= '0;
      settle_r <= SETTLE_W'(SUM_STAGES);
      window_position_r <= '0;
      pressure_count_r <= '0;
      pressure_pending_r <= 1'b0;
      wake_request_r <= 1'b0;
      dwell_count_r <= '0;
    end else begin
      awake_count_r <= awake_count_nxt;
      awake_r <= awake_nxt;
      shutdown_r <= shutdown_nxt;
      draining_r <= draining_nxt;
      waking_r <= waking_nxt;
      restart_r <= restart_nxt;
      wake_timer_r <= wake_timer_nxt;
      settle_r <= settle_nxt;
      window_position_r <= window_position_nxt;
      pressure_count_r <= pressure_count_nxt;
      pressure_pending_r <= pressure_pending_nxt;
      wake_request_r <= page_wake_r;
      dwell_count_r <= dwell_count_nxt;
    end
  end

  // Outputs
  assign o_bank_awake       = awake_r;
  assign o_bank_draining    = draining_r;
  assign o_bank_waking      = waking_r;
  assign o_bank_shutdown    = shutdown_r;
  assign o_bank_on          = ~shutdown_r;
  assign o_bank_restart     = restart_r;

  // Announce a drain in the cycle it is decided, one cycle ahead of the draining flag, so that
  // the allocator withdraws the bank's registered offer before the bank drains. The decision
  // depends on this unit's registers and the settings only.
  assign o_bank_drain_start = drain_start ? top_bank : '0;

  // Hold the data writes of the allocation set while a cell waits for a bank slot
  assign o_bank_write_wait  = i_alloc_available & alloc_mask & {NUM_BANKS{write_wait_r}};

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_bank_state[bank] = POWER_OFF;
      if (draining_r[bank]) begin
        o_bank_state[bank] = POWER_DRAINING;
      end else if (awake_r[bank]) begin
        o_bank_state[bank] = POWER_AWAKE;
      end else if (waking_r[bank]) begin
        o_bank_state[bank] = POWER_WAKING;
      end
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

  // Count the cycles of each wake against the latency taken at its start
  setting_t wake_age_r;
  setting_t wake_latency_r;

  always @(posedge i_clk) begin
    if (wake_start) begin
      wake_age_r <= '0;
      wake_latency_r <= i_settings.wake_latency;
    end else if (waking_any) begin
      wake_age_r <= wake_age_r + setting_t'(1);
    end
  end

  a_count_limits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      awake_count_r >= AWAKE_COUNT_W'(MIN_AWAKE_FLOOR) &&
      awake_count_r <= AWAKE_COUNT_W'(NUM_BANKS))
  else $error("%m: awake count %0d outside its limits", awake_count_r);

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      awake_count_r == AWAKE_COUNT_W'($countones(
      awake_r
  )))
  else $error("%m: awake count %0d does not match the awake banks %b", awake_count_r, awake_r);

  a_awake_from_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (awake_r & (awake_r + bank_mask_t'(1))) == '0)
  else $error("%m: awake banks %b are not banks 0 to A-1", awake_r);

  // A raised minimum starts a wake in the next cycle
  a_awake_minimum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (awake_count_r < min_awake) && !waking_any && !draining_any |=> waking_any ||
      (awake_count_r > $past(
      awake_count_r
  )))
  else $error("%m: awake count below the minimum with no wake under way");

  a_shutdown_above_minimum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      bank_off |-> awake_count_r > min_awake)
  else $error("%m: drain below the minimum awake count");

  a_states_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      ((awake_r & waking_r) == '0) && ((draining_r & ~awake_r) == '0) &&
      (shutdown_r == ~(awake_r | waking_r)))
  else $error("%m: bank states overlap");

  a_allocation_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      ((o_bank_awake & ~o_bank_draining & (o_bank_waking | o_bank_shutdown)) == '0))
  else $error("%m: allocation set holds a draining, waking or shut-down bank");

  a_drain_top_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (draining_r == '0) || (draining_r == top_bank))
  else $error("%m: bank other than the highest awake one drains");

  a_wake_above_top :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (waking_r == '0) || (waking_r == next_bank))
  else $error("%m: waking bank is not the one above the awake set");

  a_wake_or_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !(waking_any && draining_any))
  else $error("%m: a bank wakes while another drains");

  // Count one edge since reset, the longest look-back below. The checks that look back wait
  // for it, so that none of them compares a value from before a reset.
  logic look_back_on;

  ism_look_back u_look_back (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (look_back_on)
  );

  a_shutdown_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on) (restart_r & ~$past(
      bank_empty
  )) == '0)
  else $error("%m: bank shut down with pages allocated or an access pending");

  a_off_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) (shutdown_r & bank_busy) == '0)
  else $error("%m: access pending to a shut-down bank %b", shutdown_r & bank_busy);

  a_restart_at_shutdown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (restart_r & ~shutdown_r) == '0 && $onehot0(
      restart_r
  ))
  else $error("%m: restart pulse without a shutdown");

  // The drain flag follows its announcement, so every pop granted from the bank's last offer
  // is in the free counts before the bank can shut down
  a_drain_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || !look_back_on) (draining_r & ~$past(
      draining_r
  ) & ~$past(
      o_bank_drain_start
  )) == '0)
  else $error("%m: bank drains without an announced drain start");

  a_drain_start_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (o_bank_drain_start & (draining_r | ~awake_r)) == '0)
  else $error("%m: drain announced for a bank that drains or sleeps");

  a_wake_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      wake_complete |-> wake_age_r + setting_t'(1) == wake_latency_r)
  else $error("%m: wake took %0d cycles against a latency of %0d", wake_age_r + 1, wake_latency_r);

  a_wake_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      wake_now |-> i_settings.wake_latency == '0)
  else $error("%m: bank woken without its latency");

  // The reset marks give 256 pages against 0.83 x (128 + 32) = 133 pages used during a wake
  a_wake_mark_covers_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      100 * int'(i_settings.wake_mark) >= 83 * (int'(i_settings.wake_latency) + 32))
  else
    $error(
        "%m: wake mark %0d below 0.83 x (%0d + 32)", i_settings.wake_mark, i_settings.wake_latency
    );

  a_settings_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_settings.min_awake >= AWAKE_COUNT_W'(MIN_AWAKE_FLOOR) &&
      i_settings.min_awake <= AWAKE_COUNT_W'(NUM_BANKS) &&
      i_settings.drain_mark > i_settings.wake_mark &&
      i_settings.pressure_window >= i_settings.pressure_limit)
  else $error("%m: power settings out of range");

  a_known_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !$isunknown(
      {awake_r, draining_r, waking_r, shutdown_r, restart_r, awake_count_r}
  ))
  else $error("%m: unknown power state");
`endif

endmodule
