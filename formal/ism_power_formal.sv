// Power manager proof harness

module ism_power_formal
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Environment choices
    input power_settings_t                 i_settings,
    input logic            [NUM_BANKS-1:0] i_alloc_want,
    input logic            [NUM_BANKS-1:0] i_free_want,
    input logic            [NUM_BANKS-1:0] i_busy,
    input logic                            i_alloc_stall,
    input logic                            i_alloc_wake,
    input logic            [NUM_BANKS-1:0] i_alloc_available,
    input logic                            i_alloc_exhausted
);

  localparam int STATE_W = 2;
  localparam int AWAKE_COUNT_W = 5;
  localparam int MIN_AWAKE_FLOOR = 2;

  typedef logic [BANK_COUNT_W-1:0] bank_count_t;
  typedef logic [AWAKE_COUNT_W-1:0] awake_count_t;

  // Power manager ports
  logic        [NUM_BANKS-1:0]              awake;
  logic        [NUM_BANKS-1:0]              draining;
  logic        [NUM_BANKS-1:0]              drain_start;
  logic        [NUM_BANKS-1:0]              waking;
  logic        [NUM_BANKS-1:0]              shutdown;
  logic        [NUM_BANKS-1:0]              restart;
  logic        [NUM_BANKS-1:0][STATE_W-1:0] state;
  logic        [NUM_BANKS-1:0]              write_wait;
  bank_count_t [NUM_BANKS-1:0]              free_count_r;

  ism_power u_power (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_settings        (i_settings),
      .i_bank_free_count (free_count_r),
      .i_data_busy       (i_busy),
      .i_link_busy       ('0),
      .i_list_busy       ('0),
      .i_alloc_stall     (i_alloc_stall),
      .i_alloc_wake      (i_alloc_wake),
      .i_alloc_available (i_alloc_available),
      .i_alloc_exhausted (i_alloc_exhausted),
      .o_bank_awake      (awake),
      .o_bank_draining   (draining),
      .o_bank_drain_start(drain_start),
      .o_bank_waking     (waking),
      .o_bank_shutdown   (shutdown),
      .o_bank_on         (),
      .o_bank_restart    (restart),
      .o_bank_state      (state),
      .o_bank_write_wait (write_wait)
  );

  // Allocation set, and the allocator's registered offer taken from it a cycle earlier
  logic [NUM_BANKS-1:0] alloc_set;
  logic [NUM_BANKS-1:0] offer_r;
  logic [NUM_BANKS-1:0] powered;
  logic [NUM_BANKS-1:0] alloc;
  logic [NUM_BANKS-1:0] free;

  assign alloc_set = awake & ~draining;
  assign powered   = ~shutdown;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_r <= '0;
    end else begin
      offer_r <= alloc_set & ~drain_start;
    end
  end

  // Allocate from the registered offer only, and free allocated pages of powered banks
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      alloc[bank] = i_alloc_want[bank] && offer_r[bank] && (free_count_r[bank] != '0);
      free[bank] = i_free_want[bank] && !alloc[bank] &&
          (free_count_r[bank] != bank_count_t'(PAGES_PER_BANK));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        free_count_r[bank] <= bank_count_t'(PAGES_PER_BANK);
      end
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        free_count_r[bank] <= free_count_r[bank] - bank_count_t'(alloc[bank]) +
            bank_count_t'(free[bank]);
      end
    end
  end

  // Count powered banks
  awake_count_t powered_count;

  always_comb begin
    powered_count = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      powered_count += awake_count_t'(powered[bank]);
    end
  end

  // Keep the previous cycle for the edge checks
  logic                         past_valid_r;
  awake_count_t                 past_count_r;
  awake_count_t                 past_minimum_r;
  logic         [NUM_BANKS-1:0] past_powered_r;
  logic         [NUM_BANKS-1:0] past_alloc_set_r;
  logic         [NUM_BANKS-1:0] past_empty_r;
  logic                         minimum_held_r;
  logic                         shutdown_seen_r;

  always_ff @(posedge i_clk) begin
    past_count_r     <= powered_count;
    past_minimum_r   <= i_settings.min_awake;
    past_powered_r   <= powered;
    past_alloc_set_r <= alloc_set;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      past_empty_r[bank] <= (free_count_r[bank] == bank_count_t'(PAGES_PER_BANK)) && !i_busy[bank];
    end
    if (!i_rst_n) begin
      past_valid_r    <= 1'b0;
      minimum_held_r  <= 1'b1;
      shutdown_seen_r <= 1'b0;
    end else begin
      past_valid_r    <= 1'b1;
      minimum_held_r  <= minimum_held_r && (i_settings.min_awake == past_minimum_r);
      shutdown_seen_r <= shutdown_seen_r || (restart != '0);
    end
  end

  // Edge checks
  logic floor_ok;
  logic minimum_ok;
  logic fall_ok;
  logic set_ok;
  logic set_kept;
  logic shutdown_empty;
  logic off_free;

  always_comb begin
    floor_ok = powered_count >= awake_count_t'(MIN_AWAKE_FLOOR);
    minimum_ok = !minimum_held_r || (i_settings.min_awake != past_minimum_r) ||
        (powered_count >= i_settings.min_awake);
    fall_ok = !past_valid_r || (powered_count >= past_count_r) || (past_count_r > past_minimum_r);
    set_ok = (alloc_set & (waking | shutdown)) == '0;
    set_kept = !past_valid_r || ((past_alloc_set_r & (waking | shutdown)) == '0);
    shutdown_empty = !past_valid_r || ((past_powered_r & shutdown & ~past_empty_r) == '0);
    off_free = 1'b1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (shutdown[bank]) begin
        off_free &= (free_count_r[bank] == bank_count_t'(PAGES_PER_BANK));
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

  // Settings the register block accepts
  logic settings_legal;

  assign settings_legal = (i_settings.min_awake >= 5'(MIN_AWAKE_FLOOR)) &&
      (i_settings.min_awake <= 5'(NUM_BANKS)) &&
      (i_settings.drain_mark > i_settings.wake_mark) &&
      (i_settings.pressure_window >= i_settings.pressure_limit);

  // Assertions
`ifdef FORMAL
  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end
    assume (settings_legal);
    if (reset_seen_r) begin
      assume ((i_busy & shutdown) == '0);
    end
  end

  always_comb begin
    if (checks_on) begin
      c_drain : cover (draining != '0);
      c_shutdown : cover (restart != '0);
      c_all_awake : cover (awake == '1);
      c_wake_after_shutdown : cover (shutdown_seen_r && (waking != '0));
    end
  end

  always_comb begin
    if (checks_on) begin
      a_power_floor : assert (floor_ok);
      a_power_minimum : assert (minimum_ok);
      a_power_fall : assert (fall_ok);
      a_power_alloc_set : assert (set_ok);
      a_power_set_kept : assert (set_kept);
      a_power_shutdown_empty : assert (shutdown_empty);
      a_power_off_free : assert (off_free);
      a_power_write_wait_set : assert ((write_wait & ~alloc_set) == '0);
      a_power_offer_in_set : assert ((offer_r & ~alloc_set) == '0);
    end
  end
`else
  // Same checks as concurrent assertions for the simulator
  a_power_floor_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) floor_ok)
  else $error("%m: %0d banks powered, below the floor", powered_count);

  a_power_minimum_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) minimum_ok)
  else $error("%m: %0d banks powered with a minimum of %0d", powered_count, i_settings.min_awake);

  a_power_fall_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) fall_ok)
  else $error("%m: bank shut down at %0d powered banks", past_count_r);

  a_power_alloc_set_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) set_ok)
  else $error("%m: allocation set %b holds a waking or shut-down bank", alloc_set);

  a_power_set_kept_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) set_kept)
  else $error("%m: bank left the allocation set straight to waking or shutdown");

  a_power_shutdown_empty_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) shutdown_empty)
  else $error("%m: bank shut down with pages allocated or an access pending");

  a_power_offer_in_set_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) (offer_r & ~alloc_set) == '0)
  else $error("%m: registered offer %b outside the allocation set %b", offer_r, alloc_set);

  a_power_off_free_sim :
  assert property (@(posedge i_clk) disable iff (!checks_on) off_free)
  else $error("%m: shut-down bank holds allocated pages");
`endif

endmodule
