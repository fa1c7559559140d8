// Egress chain walker and stream

module ism_egress
  import ism_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_idle,

    // Grant
    input logic  i_walk_valid,
    input walk_t i_walk,
    input logic  i_lone_valid,
    input logic  i_lone,

    // Cut-through writers
    input writer_state_t [NUM_PORTS-1:0] i_writer_state,
    input logic                          i_writer_end_notify,
    input writer_end_t                   i_writer_end_notice,

    // Data reads
    output logic       o_read_valid,
    output page_t      o_read_page,
    output read_prio_e o_read_prio,
    input  logic       i_read_ready,
    input  logic       i_read_rvalid,
    input  cell_data_t i_read_data,

    // Link reads
    output logic  o_link_valid,
    output page_t o_link_page,
    output logic  o_link_scheduled,
    input  logic  i_link_ready,
    input  logic  i_link_rvalid,
    input  page_t i_link_next,
    input  logic  i_link_uncorrectable,

    // Page frees
    output logic  o_free_valid,
    output page_t o_free_page,
    output logic  o_free_head,
    input  logic  i_free_ready,

    output logic        o_left_valid,
    output cell_count_t o_left_pages,

    // Finish of a shared copy
    output logic  o_finish_valid,
    output page_t o_finish_head,
    output logic  o_finish_aborted,
    output logic  o_finish_cut,
    output port_t o_finish_src,
    output logic  o_finish_lone,
    input  logic  i_finish_ready,

    // Egress stream
    output logic                  o_tx_tvalid,
    input  logic                  i_tx_tready,
    output logic     [BEAT_W-1:0] o_tx_tdata,
    output logic     [KEEP_W-1:0] o_tx_tkeep,
    output logic                  o_tx_tlast,
    output tx_user_t              o_tx_tuser,

    // Charges of a copy whose last beat is taken
    output logic    o_return_valid,
    output charge_t o_return,

    // Pages a lone walker holds past its copy's return
    output logic        o_held_valid,
    output cell_count_t o_held_pages,
    output logic        o_held_free
);

  logic        buffer_room;
  logic        stream_room;
  logic        walk_start;
  logic        walk_tag;
  logic        walk_end_known;
  logic        walk_writer_aborted;
  logic        walk_error;
  length_t     walk_length_m1;
  stream_t     walk_stream;
  class_t      walk_class;
  cell_count_t walk_commit;
  logic        walk_writer_open;
  port_t       walk_src_port;
  cell_count_t walk_ingress_cells;
  logic        walk_charge_cut;
  cell_count_t walk_charged_cells;
  logic        walk_owed;
  logic        return_tag;

  // Follow the chain and issue reads and frees
  ism_egress_walk #(
      .PORT(PORT)
  ) u_walk (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .o_idle              (o_idle),
      .i_walk_valid        (i_walk_valid),
      .i_walk              (i_walk),
      .i_lone_valid        (i_lone_valid),
      .i_lone              (i_lone),
      .i_writer_state      (i_writer_state),
      .i_writer_end_notify (i_writer_end_notify),
      .i_writer_end_notice (i_writer_end_notice),
      .o_read_valid        (o_read_valid),
      .o_read_page         (o_read_page),
      .o_read_prio         (o_read_prio),
      .i_read_ready        (i_read_ready),
      .i_read_rvalid       (i_read_rvalid),
      .o_link_valid        (o_link_valid),
      .o_link_page         (o_link_page),
      .o_link_scheduled    (o_link_scheduled),
      .i_link_ready        (i_link_ready),
      .i_link_rvalid       (i_link_rvalid),
      .i_link_next         (i_link_next),
      .i_link_uncorrectable(i_link_uncorrectable),
      .o_free_valid        (o_free_valid),
      .o_free_page         (o_free_page),
      .o_free_head         (o_free_head),
      .o_left_valid        (o_left_valid),
      .o_left_pages        (o_left_pages),
      .i_free_ready        (i_free_ready),
      .o_finish_valid      (o_finish_valid),
      .o_finish_head       (o_finish_head),
      .o_finish_aborted    (o_finish_aborted),
      .o_finish_cut        (o_finish_cut),
      .o_finish_src        (o_finish_src),
      .o_finish_lone       (o_finish_lone),
      .i_finish_ready      (i_finish_ready),
      .i_buffer_room       (buffer_room),
      .i_stream_room       (stream_room),
      .o_walk_start        (walk_start),
      .o_tag               (walk_tag),
      .o_end_known         (walk_end_known),
      .o_writer_aborted    (walk_writer_aborted),
      .o_error             (walk_error),
      .o_length_m1         (walk_length_m1),
      .o_stream            (walk_stream),
      .o_class             (walk_class),
      .o_commit            (walk_commit),
      .o_writer_open       (walk_writer_open),
      .o_src_port          (walk_src_port),
      .o_ingress_cells     (walk_ingress_cells),
      .o_charge_cut        (walk_charge_cut),
      .o_charged_cells     (walk_charged_cells),
      .o_owed              (walk_owed),
      .i_return_taken      (o_return_valid && (return_tag == walk_tag)),
      .o_held_valid        (o_held_valid),
      .o_held_pages        (o_held_pages),
      .o_held_free         (o_held_free)
  );

  // Buffer the returned cells and cut them into beats
  ism_egress_stream #(
      .PORT(PORT)
  ) u_stream (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_walk_start         (walk_start),
      .i_walk_tag           (walk_tag),
      .i_walk_end_known     (walk_end_known),
      .i_walk_writer_aborted(walk_writer_aborted),
      .i_walk_error         (walk_error),
      .i_walk_length_m1     (walk_length_m1),
      .i_walk_stream        (walk_stream),
      .i_walk_class         (walk_class),
      .i_walk_commit        (walk_commit),
      .i_walk_writer_open   (walk_writer_open),
      .i_walk_src_port      (walk_src_port),
      .i_walk_ingress_cells (walk_ingress_cells),
      .i_walk_charge_cut    (walk_charge_cut),
      .i_walk_charged_cells (walk_charged_cells),
      .i_walk_owed          (walk_owed),
      .i_read_valid         (o_read_valid),
      .i_read_ready         (i_read_ready),
      .i_read_rvalid        (i_read_rvalid),
      .i_read_data          (i_read_data),
      .o_buffer_room        (buffer_room),
      .o_stream_room        (stream_room),
      .o_tx_tvalid          (o_tx_tvalid),
      .i_tx_tready          (i_tx_tready),
      .o_tx_tdata           (o_tx_tdata),
      .o_tx_tkeep           (o_tx_tkeep),
      .o_tx_tlast           (o_tx_tlast),
      .o_tx_tuser           (o_tx_tuser),
      .o_return_valid       (o_return_valid),
      .o_return             (o_return),
      .o_return_tag         (return_tag)
  );

endmodule
