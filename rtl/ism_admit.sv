// Admission

module ism_admit
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings and status
    input admit_settings_t                    i_settings,
    input setting_t                           i_shared_limit,
    input logic                               i_backlog,
    input logic            [PAGE_COUNT_W-1:0] i_free_count,

    // Cell
    input logic      i_cell_valid,
    input port_t     i_cell_port,
    input logic      i_cell_first,
    input logic      i_cell_last,
    input logic      i_cell_discard,
    input logic      i_cell_cut_through,
    input port_map_t i_cell_port_map,
    input class_t    i_cell_class,
    input color_e    i_cell_color,

    // Cut of a cut-through copy
    input logic       i_flush_cut_valid,
    input port_t      i_flush_cut_src,
    input port_t      i_flush_cut_dest,
    input frame_tag_t i_flush_cut_tag,
    input logic       i_flush_cut_lone,

    // Decision
    output logic                         o_decision_valid,
    output port_map_t                    o_copies,
    output port_map_t                    o_refused,
    output drop_reason_e [NUM_PORTS-1:0] o_refused_reason,
    output cell_count_t  [NUM_PORTS-1:0] o_ingress_cells,
    output port_map_t                    o_flush_cut,
    output port_map_t                    o_held,

    // Cut taken at admission, with the pages it leaves uncharged
    output logic        o_cut_valid,
    output port_t       o_cut_src,
    output port_t       o_cut_dest,
    output cell_count_t o_cut_uncharged,

    // Charge returns
    input logic    [NUM_PORTS-1:0] i_return_valid,
    input charge_t [NUM_PORTS-1:0] i_return,
    input logic                    i_flush_return_valid,
    input charge_t                 i_flush_return,

    // Pages that no copy pays for
    input logic                           i_release_count_valid,
    input release_pages_t                 i_release_count_pages,
    input logic                           i_discard_valid,
    input logic                           i_discard_ready,
    input cell_count_t                    i_discard_pages,
    input logic           [NUM_PORTS-1:0] i_held_valid,
    input cell_count_t    [NUM_PORTS-1:0] i_held_pages,
    input logic           [NUM_PORTS-1:0] i_held_free,
    input logic           [NUM_PORTS-1:0] i_walker_left_valid,
    input cell_count_t    [NUM_PORTS-1:0] i_walker_left_pages,
    input logic                           i_reclaim_free_valid,
    input logic                           i_reclaim_free_ready,
    input logic                           i_reclaim_left_valid,
    input cell_count_t                    i_reclaim_left_pages,
    input logic                           i_sweep_free_valid,
    input logic                           i_sweep_free_ready,
    input logic                           i_writer_end_notify,
    input cell_count_t                    i_writer_end_uncharged,

    // Checks of the uncharged pages only
    input logic                 i_reclaim_busy,
    input logic                 i_release_valid,
    input logic [NUM_PORTS-1:0] i_walker_idle,
    input logic                 i_alloc_stall,
    input logic [NUM_BANKS-1:0] i_bank_awake,
    input logic [          7:0] i_reclaim_share,

    // Pending commit
    input  setting_t [NUM_QUEUES-1:0] i_candidate_reservation,
    output setting_t                  o_candidate_use,
    output logic                      o_candidate_valid,

    // Status
    output setting_t                  o_shared_use,
    output setting_t                  o_uncharged,
    output setting_t                  o_reserved_use,
    output setting_t [NUM_QUEUES-1:0] o_queue_depth,
    output setting_t [ NUM_PORTS-1:0] o_ingress_shared
);

  localparam int SUM_LATENCY = 4;
  localparam int SUM_W = SETTING_W + $clog2(NUM_QUEUES + 2);
  localparam int THRESHOLD_W = SETTING_W + 7;
  localparam int QUEUE_RELEASE_W = CELL_COUNT_W + 2;
  localparam int PORT_RELEASE_W = CELL_COUNT_W + $clog2(NUM_PORTS + 2);
  localparam int INGRESS_W = SETTING_W + 1;
  localparam int SHARED_LEAVES = NUM_QUEUES + 1;

  typedef logic [PAGE_COUNT_W-1:0] page_count_t;
  typedef logic [SUM_W-1:0] sum_t;

  // Settings the cells are decided under
  /* verilator lint_off UNUSEDSIGNAL */
  // The shared size is taken from i_shared_limit, which a pending commit can lower
  admit_settings_t                                                           settings_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                      settings_load;
  logic                                                                      settings_clk;

  // Accounts and returns
  setting_t        [   NUM_QUEUES-1:0]                                       queue_depth;
  logic            [    NUM_PORTS-1:0][      INGRESS_W-1:0]                  ingress_shared;
  logic            [   NUM_QUEUES-1:0][QUEUE_RELEASE_W-1:0]                  queue_release;
  logic            [    NUM_PORTS-1:0][ PORT_RELEASE_W-1:0]                  port_release;
  logic            [  NUM_CLASSES-1:0][                1:0][THRESHOLD_W-1:0] threshold;
  page_count_t                                                               uncharged;
  logic                                                                      cut_return_valid;
  charge_t                                                                   cut_return;
  logic                                                                      cut_pages_valid;
  cell_count_t                                                               cut_pages;

  // Sums
  setting_t        [SHARED_LEAVES-1:0]                                       shared_leaf;
  setting_t        [   NUM_QUEUES-1:0]                                       reserved_leaf;
  sum_t                                                                      shared_use;
  sum_t                                                                      reserved_use;

  function automatic setting_t saturate(sum_t value);
    return (value > sum_t'({SETTING_W{1'b1}})) ? '1 : setting_t'(value);
  endfunction

  // Clock the settings only when they change, which is at a commit
  assign settings_load = !i_rst_n || (i_settings != settings_r);

  ism_clock_gate u_settings_clock_gate (
      .i_clk        (i_clk),
      .i_enable     (settings_load),
      .i_test_enable(1'b0),
      .o_gclk       (settings_clk)
  );

  // Register the settings, so a change reaches the thresholds and the charge loop together
  always_ff @(posedge settings_clk) begin
    if (!i_rst_n) begin
      settings_r <= reset_admit_settings();
    end else begin
      settings_r <= i_settings;
    end
  end

  ism_admit_return #(
      .QUEUE_RELEASE_W(QUEUE_RELEASE_W),
      .PORT_RELEASE_W (PORT_RELEASE_W)
  ) u_return (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_return_valid      (i_return_valid),
      .i_return            (i_return),
      .i_flush_return_valid(i_flush_return_valid),
      .i_flush_return      (i_flush_return),
      .i_cut_return_valid  (cut_return_valid),
      .i_cut_return        (cut_return),
      .o_queue_release     (queue_release),
      .o_port_release      (port_release)
  );

  ism_admit_charge #(
      .THRESHOLD_W    (THRESHOLD_W),
      .QUEUE_RELEASE_W(QUEUE_RELEASE_W),
      .PORT_RELEASE_W (PORT_RELEASE_W),
      .INGRESS_W      (INGRESS_W)
  ) u_charge (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_class_profile   (settings_r.class_profile),
      .i_ingress_limit   (settings_r.ingress_limit),
      .i_reservation     (settings_r.reservation),
      .i_threshold       (threshold),
      .i_backlog         (i_backlog),
      .i_cell_valid      (i_cell_valid),
      .i_cell_port       (i_cell_port),
      .i_cell_first      (i_cell_first),
      .i_cell_last       (i_cell_last),
      .i_cell_discard    (i_cell_discard),
      .i_cell_cut_through(i_cell_cut_through),
      .i_cell_port_map   (i_cell_port_map),
      .i_cell_class      (i_cell_class),
      .i_cell_color      (i_cell_color),
      .i_flush_cut_valid (i_flush_cut_valid),
      .i_flush_cut_src   (i_flush_cut_src),
      .i_flush_cut_dest  (i_flush_cut_dest),
      .i_flush_cut_tag   (i_flush_cut_tag),
      .i_flush_cut_lone  (i_flush_cut_lone),
      .o_decision_valid  (o_decision_valid),
      .o_copies          (o_copies),
      .o_refused         (o_refused),
      .o_refused_reason  (o_refused_reason),
      .o_ingress_cells   (o_ingress_cells),
      .o_flush_cut       (o_flush_cut),
      .o_held            (o_held),
      .o_cut_return_valid(cut_return_valid),
      .o_cut_return      (cut_return),
      .o_cut_pages_valid (cut_pages_valid),
      .o_cut_pages       (cut_pages),
      .o_cut_valid       (o_cut_valid),
      .o_cut_src         (o_cut_src),
      .o_cut_dest        (o_cut_dest),
      .o_cut_uncharged   (o_cut_uncharged),
      .i_queue_release   (queue_release),
      .i_port_release    (port_release),
      .o_queue_depth     (queue_depth),
      .o_ingress_shared  (ingress_shared)
  );

  // Count pages charged to no queue
  ism_admit_uncharged u_uncharged (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_release_count_valid(i_release_count_valid),
      .i_release_count_pages(i_release_count_pages),
      .i_discard_valid      (i_discard_valid),
      .i_discard_ready      (i_discard_ready),
      .i_discard_pages      (i_discard_pages),
      .i_held_valid         (i_held_valid),
      .i_held_pages         (i_held_pages),
      .i_held_free          (i_held_free),
      .i_walker_left_valid  (i_walker_left_valid),
      .i_walker_left_pages  (i_walker_left_pages),
      .i_reclaim_free_valid (i_reclaim_free_valid),
      .i_reclaim_free_ready (i_reclaim_free_ready),
      .i_reclaim_left_valid (i_reclaim_left_valid),
      .i_reclaim_left_pages (i_reclaim_left_pages),
      .i_sweep_free_valid   (i_sweep_free_valid),
      .i_sweep_free_ready   (i_sweep_free_ready),
      .i_cut_valid          (cut_pages_valid),
      .i_cut_pages          (cut_pages),
      .i_end_valid          (i_writer_end_notify),
      .i_end_pages          (i_writer_end_uncharged),
      .i_reclaim_busy       (i_reclaim_busy),
      .i_release_valid      (i_release_valid),
      .i_walker_idle        (i_walker_idle),
      .i_alloc_stall        (i_alloc_stall),
      .i_bank_awake         (i_bank_awake),
      .i_reclaim_share      (i_reclaim_share),
      .o_uncharged          (uncharged)
  );

  // Split every queue into its reserved and shared parts
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      setting_t depth;
      setting_t reservation;
      depth = queue_depth[queue];
      reservation = settings_r.reservation[queue];
      shared_leaf[queue] = (depth > reservation) ? depth - reservation : '0;
      reserved_leaf[queue] = (depth > reservation) ? reservation : depth;
    end
    shared_leaf[NUM_QUEUES] = setting_t'(uncharged);
  end

  ism_admit_sum_tree #(
      .LEAVES (SHARED_LEAVES),
      .LEAF_W (SETTING_W),
      .SUM_W  (SUM_W),
      .LATENCY(SUM_LATENCY)
  ) u_shared_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_leaf (shared_leaf),
      .o_sum  (shared_use)
  );

  ism_admit_sum_tree #(
      .LEAVES (NUM_QUEUES),
      .LEAF_W (SETTING_W),
      .SUM_W  (SUM_W),
      .LATENCY(SUM_LATENCY)
  ) u_reserved_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_leaf (reserved_leaf),
      .o_sum  (reserved_use)
  );

  ism_admit_threshold #(
      .SUM_W      (SUM_W),
      .THRESHOLD_W(THRESHOLD_W)
  ) u_threshold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_shared_use   (shared_use),
      .i_shared_limit (i_shared_limit),
      .i_class_profile(i_settings.class_profile),
      .o_threshold    (threshold)
  );

  ism_admit_candidate u_candidate (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_queue_depth          (queue_depth),
      .i_candidate_reservation(i_candidate_reservation),
      .i_uncharged            (uncharged),
      .o_candidate_use        (o_candidate_use),
      .o_candidate_valid      (o_candidate_valid)
  );

  // Drive status
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_ingress_shared[port] = saturate(sum_t'(ingress_shared[port]));
    end
  end

  assign o_shared_use   = saturate(shared_use);
  assign o_reserved_use = saturate(reserved_use);
  assign o_uncharged    = setting_t'(uncharged);
  assign o_queue_depth  = queue_depth;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;
  sum_t unused_reserved;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  // Sum the reserved pages not yet used in the same cycle, which only simulation builds
  always_comb begin
    unused_reserved = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (settings_r.class_profile[queue%NUM_CLASSES].scheduled) begin
        unused_reserved = unused_reserved +
            sum_t'(setting_t'(settings_r.reservation[queue] - reserved_leaf[queue]));
      end
    end
  end

  a_reserved_pages_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      sum_t'(i_free_count) + sum_t'(uncharged) >= unused_reserved)
  else $error("%m: free and uncharged pages below the reserved pages not yet used");

  a_copy_taken_or_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) (o_copies & o_refused) == '0)
  else $error("%m: a copy both taken and refused");

  a_decision_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_decision_valid == $past(
      i_cell_valid
  ))
  else $error("%m: decision not one cycle after its request");
`endif

endmodule
