// Write pipeline

module ism_write_pipe
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input settings_t i_settings,
    input logic i_epoch,

    // Cells from the ingress ports
    input  logic       [NUM_PORTS-1:0] i_cell_valid,
    output logic       [NUM_PORTS-1:0] o_cell_ready,
    input  cell_data_t [NUM_PORTS-1:0] i_cell_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // Cell byte counts and the error bit are not needed past the ingress
    input  cell_info_t [NUM_PORTS-1:0] i_cell_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  length_t    [NUM_PORTS-1:0] i_cell_limit,

    // Admission request and decision
    output logic                        o_admit_valid,
    output port_t                       o_admit_port,
    output logic                        o_admit_first,
    output logic                        o_admit_last,
    output logic                        o_admit_discard,
    output logic                        o_admit_cut_through,
    output port_map_t                   o_admit_port_map,
    output class_t                      o_admit_class,
    output color_e                      o_admit_color,
    input  logic                        i_decision_valid,
    input  port_map_t                   i_decision_copies,
    input  port_map_t                   i_decision_refused,
    input  cell_count_t [NUM_PORTS-1:0] i_decision_ingress_cells,
    input  port_map_t                   i_decision_flush_cut,
    input  port_map_t                   i_decision_held,

    // Flush cuts from the queue unit, and on to admission
    input  logic       i_flush_cut_valid,
    input  port_t      i_flush_cut_src,
    input  port_t      i_flush_cut_dest,
    input  page_t      i_flush_cut_head,
    input  logic       i_flush_cut_lone,
    output logic       o_admit_flush_cut_valid,
    output port_t      o_admit_flush_cut_src,
    output port_t      o_admit_flush_cut_dest,
    output frame_tag_t o_admit_flush_cut_tag,
    output logic       o_admit_flush_cut_lone,

    // Cuts taken at admission
    input logic        i_admit_cut_valid,
    input port_t       i_admit_cut_src,
    input port_t       i_admit_cut_dest,
    input cell_count_t i_admit_cut_uncharged,

    // Page allocation
    input  logic   [NUM_BANKS-1:0]                    i_alloc_available,
    input  logic   [NUM_BANKS-1:0][CACHE_LEVEL_W-1:0] i_alloc_level,
    input  index_t [NUM_BANKS-1:0]                    i_alloc_index,
    output logic                                      o_alloc_valid,
    output bank_t                                     o_alloc_bank,
    output logic                                      o_alloc_epoch,
    output logic                                      o_alloc_stall,
    output logic                                      o_alloc_wake,

    // Data writes
    input  logic       [NUM_BANKS-1:0] i_bank_write_ready,
    input  logic       [NUM_BANKS-1:0] i_bank_write_asleep,
    output logic                       o_bank_write_valid,
    output page_t                      o_bank_write_page,
    output cell_data_t                 o_bank_write_data,

    // Chain link writes
    output logic                  o_chain_valid,
    output page_t                 o_chain_page,
    output page_t                 o_chain_next,
    output port_t                 o_chain_tag,
    input  logic  [NUM_BANKS-1:0] i_chain_ready,
    input  logic                  i_chain_done,
    input  port_t                 i_chain_done_tag,

    // Frames to the queue unit
    output logic   o_enqueue_valid,
    output frame_t o_enqueue_frame,
    input  logic   i_enqueue_ready,

    // Cut-through writers, and the epochs that have one active
    output writer_state_t [NUM_PORTS-1:0] o_writer_state,
    // Maximum length in force at the first beat of each port's latest cut-through frame
    output length_t       [NUM_PORTS-1:0] o_writer_limit,
    output logic          [          1:0] o_epoch_writer,
    output logic                          o_writer_end_valid,
    output writer_end_t                   o_writer_end,
    input  logic                          i_writer_end_ready,

    // Discarded chains to reclaim
    output logic     o_discard_valid,
    output release_t o_discard,
    input  logic     i_discard_ready
);

  // Cut-through frame limits
  length_t     [NUM_PORTS-1:0] writer_limit_r;

  // Pick
  logic                        pick_enable;
  logic                        pick_valid;
  port_t                       pick_port;

  // Admission slot
  logic                        admit_valid;
  logic                        admit_ready;
  port_t                       admit_port;
  cell_data_t                  admit_data;
  cell_info_t                  admit_info;
  port_map_t                   admit_copies;
  port_map_t                   admit_refused;
  cell_count_t [NUM_PORTS-1:0] admit_ingress_cells;
  port_map_t                   admit_held;
  logic                        admit_speed_ok;

  // Frame context lookup
  port_t                       lookup_port;
  logic                        lookup_drop;
  logic                        lookup_ct;
  logic                        lookup_writer_active;
  page_t                       lookup_head;
  page_t                       lookup_prev;
  cell_count_t                 lookup_placed;
  logic                        lookup_epoch;

  // Context update
  logic                        update_valid;
  port_t                       update_port;
  page_t                       update_page;
  logic                        update_place;
  logic                        update_first;
  logic                        update_last;
  logic                        update_bad;
  logic                        update_empty;
  logic                        update_ct_start;
  logic                        update_ct_end;
  length_t                     update_length;
  port_map_t                   update_copies;
  port_map_t                   update_refused;
  cell_count_t [NUM_PORTS-1:0] update_ingress_cells;
  port_map_t                   update_held;
  logic                        update_epoch;

  // Port status
  logic        [NUM_PORTS-1:0] pending_zero;
  logic        [NUM_PORTS-1:0] writer_active;
  logic        [NUM_PORTS-1:0] end_armed;
  logic        [NUM_PORTS-1:0] hold_wait;

  // Frame end and holding queue
  logic                        end_valid;
  frame_t                      end_frame;
  logic                        hold_room;
  logic                        hold_valid;
  frame_t                      hold_frame;
  logic                        hold_ready;

  // Enqueue output
  logic                        enqueue_load;
  logic                        enqueue_accept;
  logic                        enqueue_valid_r;
  logic                        enqueue_valid_nxt;
  frame_t                      enqueue_frame_r;

  // Pick a port round robin
  ism_write_pick u_pick (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cell_valid   (i_cell_valid),
      .i_cell_info    (i_cell_info),
      .o_cell_ready   (o_cell_ready),
      .i_writer_active(writer_active),
      .i_end_armed    (end_armed),
      .i_hold_wait    (hold_wait),
      .i_enable       (pick_enable),
      .o_valid        (pick_valid),
      .o_port         (pick_port)
  );

  // Decide the copies of the picked cell
  ism_write_admit u_admit (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_settings              (i_settings),
      .i_pick_valid            (pick_valid),
      .i_pick_port             (pick_port),
      .o_pick_enable           (pick_enable),
      .i_cell_data             (i_cell_data),
      .i_cell_info             (i_cell_info),
      .o_request_valid         (o_admit_valid),
      .o_request_port          (o_admit_port),
      .o_request_first         (o_admit_first),
      .o_request_last          (o_admit_last),
      .o_request_discard       (o_admit_discard),
      .o_request_cut_through   (o_admit_cut_through),
      .o_request_port_map      (o_admit_port_map),
      .o_request_class         (o_admit_class),
      .o_request_color         (o_admit_color),
      .i_decision_valid        (i_decision_valid),
      .i_decision_copies       (i_decision_copies),
      .i_decision_refused      (i_decision_refused),
      .i_decision_ingress_cells(i_decision_ingress_cells),
      .i_decision_flush_cut    (i_decision_flush_cut),
      .i_decision_held         (i_decision_held),
      .o_valid                 (admit_valid),
      .i_ready                 (admit_ready),
      .o_port                  (admit_port),
      .o_data                  (admit_data),
      .o_info                  (admit_info),
      .o_copies                (admit_copies),
      .o_refused               (admit_refused),
      .o_ingress_cells         (admit_ingress_cells),
      .o_held                  (admit_held),
      .o_speed_ok              (admit_speed_ok)
  );

  // Place the cell in a page and chain it
  ism_write_alloc u_alloc (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_epoch               (i_epoch),
      .i_admit_valid         (admit_valid),
      .o_admit_ready         (admit_ready),
      .i_admit_port          (admit_port),
      .i_admit_data          (admit_data),
      .i_admit_info          (admit_info),
      .i_admit_copies        (admit_copies),
      .i_admit_refused       (admit_refused),
      .i_admit_ingress_cells (admit_ingress_cells),
      .i_admit_held          (admit_held),
      .i_admit_speed_ok      (admit_speed_ok),
      .i_alloc_available     (i_alloc_available),
      .i_alloc_level         (i_alloc_level),
      .i_alloc_index         (i_alloc_index),
      .o_alloc_valid         (o_alloc_valid),
      .o_alloc_bank          (o_alloc_bank),
      .o_alloc_epoch         (o_alloc_epoch),
      .o_alloc_stall         (o_alloc_stall),
      .o_alloc_wake          (o_alloc_wake),
      .i_bank_write_ready    (i_bank_write_ready),
      .i_bank_write_asleep   (i_bank_write_asleep),
      .o_bank_write_valid    (o_bank_write_valid),
      .o_bank_write_page     (o_bank_write_page),
      .o_bank_write_data     (o_bank_write_data),
      .o_chain_valid         (o_chain_valid),
      .o_chain_page          (o_chain_page),
      .o_chain_next          (o_chain_next),
      .o_chain_tag           (o_chain_tag),
      .i_chain_ready         (i_chain_ready),
      .o_lookup_port         (lookup_port),
      .i_lookup_drop         (lookup_drop),
      .i_lookup_ct           (lookup_ct),
      .i_lookup_writer_active(lookup_writer_active),
      .i_lookup_head         (lookup_head),
      .i_lookup_prev         (lookup_prev),
      .i_lookup_placed       (lookup_placed),
      .i_lookup_epoch        (lookup_epoch),
      .o_update_valid        (update_valid),
      .o_update_port         (update_port),
      .o_update_page         (update_page),
      .o_update_place        (update_place),
      .o_update_first        (update_first),
      .o_update_last         (update_last),
      .o_update_bad          (update_bad),
      .o_update_empty        (update_empty),
      .o_update_ct_start     (update_ct_start),
      .o_update_ct_end       (update_ct_end),
      .o_update_length       (update_length),
      .o_update_copies       (update_copies),
      .o_update_refused      (update_refused),
      .o_update_ingress_cells(update_ingress_cells),
      .o_update_held         (update_held),
      .o_update_epoch        (update_epoch),
      .o_end_valid           (end_valid),
      .o_end_frame           (end_frame),
      .i_hold_room           (hold_room),
      .o_discard_valid       (o_discard_valid),
      .o_discard             (o_discard),
      .i_discard_ready       (i_discard_ready)
  );

  // Track each port's frame and cut-through writer
  ism_write_context u_context (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_lookup_port         (lookup_port),
      .o_lookup_drop         (lookup_drop),
      .o_lookup_ct           (lookup_ct),
      .o_lookup_writer_active(lookup_writer_active),
      .o_lookup_head         (lookup_head),
      .o_lookup_prev         (lookup_prev),
      .o_lookup_placed       (lookup_placed),
      .o_lookup_epoch        (lookup_epoch),
      .i_update_valid        (update_valid),
      .i_update_port         (update_port),
      .i_update_page         (update_page),
      .i_update_place        (update_place),
      .i_update_first        (update_first),
      .i_update_last         (update_last),
      .i_update_bad          (update_bad),
      .i_update_empty        (update_empty),
      .i_update_ct_start     (update_ct_start),
      .i_update_ct_end       (update_ct_end),
      .i_update_length       (update_length),
      .i_update_copies       (update_copies),
      .i_update_refused      (update_refused),
      .i_update_ingress_cells(update_ingress_cells),
      .i_update_held         (update_held),
      .i_update_epoch        (update_epoch),
      .i_chain_valid         (o_chain_valid),
      .i_chain_tag           (o_chain_tag),
      .i_chain_done          (i_chain_done),
      .i_chain_done_tag      (i_chain_done_tag),
      .i_enqueue_accept      (enqueue_accept),
      .i_enqueue_port        (enqueue_frame_r.src_port),
      .i_enqueue_cut_through (enqueue_frame_r.cut_through),
      .i_flush_cut_valid     (i_flush_cut_valid),
      .i_flush_cut_src       (i_flush_cut_src),
      .i_flush_cut_dest      (i_flush_cut_dest),
      .i_flush_cut_head      (i_flush_cut_head),
      .i_flush_cut_lone      (i_flush_cut_lone),
      .o_admit_cut_valid     (o_admit_flush_cut_valid),
      .o_admit_cut_src       (o_admit_flush_cut_src),
      .o_admit_cut_dest      (o_admit_flush_cut_dest),
      .o_admit_cut_tag       (o_admit_flush_cut_tag),
      .o_admit_cut_lone      (o_admit_flush_cut_lone),
      .i_cut_taken_valid     (i_admit_cut_valid),
      .i_cut_taken_src       (i_admit_cut_src),
      .i_cut_taken_dest      (i_admit_cut_dest),
      .i_cut_taken_uncharged (i_admit_cut_uncharged),
      .o_pending_zero        (pending_zero),
      .o_writer_active       (writer_active),
      .o_end_armed           (end_armed),
      .o_epoch_writer        (o_epoch_writer),
      .o_writer_state        (o_writer_state),
      .o_writer_end_valid    (o_writer_end_valid),
      .o_writer_end          (o_writer_end),
      .i_writer_end_ready    (i_writer_end_ready)
  );

  // Hold ended frames until their chain writes are done
  ism_write_hold u_hold (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_end_valid   (end_valid),
      .i_end_frame   (end_frame),
      .o_room        (hold_room),
      .i_pending_zero(pending_zero),
      .o_port_wait   (hold_wait),
      .o_frame_valid (hold_valid),
      .o_frame       (hold_frame),
      .i_frame_ready (hold_ready)
  );

  // Keep the maximum length of each port's latest cut-through frame from its first cell. The
  // pick holds back such a cell while the port's writer is active, so the register names the
  // active writer's frame until its end is taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writer_limit_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (o_cell_ready[port] && i_cell_valid[port] && i_cell_info[port].first && !i_cell_info[port].last &&
            i_cell_info[port].user.cut_through) begin
          writer_limit_r[port] <= i_cell_limit[port];
        end
      end
    end
  end

  assign o_writer_limit    = writer_limit_r;

  // Register the frame to the queue unit
  assign hold_ready        = !enqueue_valid_r || i_enqueue_ready;
  assign enqueue_load      = hold_valid && hold_ready;
  assign enqueue_accept    = enqueue_valid_r && i_enqueue_ready;
  assign enqueue_valid_nxt = enqueue_load || (enqueue_valid_r && !i_enqueue_ready);

  always_ff @(posedge i_clk) begin
    if (enqueue_load) begin
      enqueue_frame_r <= hold_frame;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enqueue_valid_r <= 1'b0;
    end else begin
      enqueue_valid_r <= enqueue_valid_nxt;
    end
  end

  assign o_enqueue_valid = enqueue_valid_r;
  assign o_enqueue_frame = enqueue_frame_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_enqueue_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_enqueue_valid && !i_enqueue_ready |=> o_enqueue_valid && $stable(
      o_enqueue_frame
  ))
  else $error("%m: enqueue changed before it was taken");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_checks
    a_cell_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_cell_valid[port] && !o_cell_ready[port] |=> i_cell_valid[port]
        && $stable(
        i_cell_data[port]
    ) && $stable(
        i_cell_info[port]
    ))
    else $error("%m: ingress cell changed before it was taken");
  end

  // Check that no store-and-forward frame goes out with a chain write still
  // outstanding: every write issued up to its last cell must be done by then
  int unsigned chain_issued_total[NUM_PORTS];
  int unsigned chain_done_total  [NUM_PORTS];
  int unsigned frame_mark        [NUM_PORTS] [$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !checks_on) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        chain_issued_total[port] <= 0;
        chain_done_total[port]   <= 0;
        frame_mark[port].delete();
      end
    end else begin
      if (o_chain_valid) begin
        chain_issued_total[o_chain_tag] <= chain_issued_total[o_chain_tag] + 1;
      end
      if (i_chain_done) begin
        chain_done_total[i_chain_done_tag] <= chain_done_total[i_chain_done_tag] + 1;
      end
      if (end_valid && !end_frame.cut_through) begin
        frame_mark[end_frame.src_port].push_back(chain_issued_total[end_frame.src_port]);
      end
      if (enqueue_load && !hold_frame.cut_through) begin
        a_no_pending_enqueue :
        assert (frame_mark[hold_frame.src_port].size() != 0 &&
                int'(chain_done_total[hold_frame.src_port]
                     - frame_mark[hold_frame.src_port][0]) >= 0)
        else $error("%m: frame enqueued with chain writes outstanding");
        if (frame_mark[hold_frame.src_port].size() != 0) begin
          void'(frame_mark[hold_frame.src_port].pop_front());
        end
      end
    end
  end
`endif

endmodule
