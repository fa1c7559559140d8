// Egress cell buffer and stream

module ism_egress_stream
  import ism_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Walk state
    input logic        i_walk_start,
    input logic        i_walk_tag,
    input logic        i_walk_end_known,
    input logic        i_walk_writer_aborted,
    input logic        i_walk_error,
    input length_t     i_walk_length_m1,
    input stream_t     i_walk_stream,
    input class_t      i_walk_class,
    input cell_count_t i_walk_commit,
    input logic        i_walk_writer_open,
    input port_t       i_walk_src_port,
    input cell_count_t i_walk_ingress_cells,
    input logic        i_walk_charge_cut,
    input cell_count_t i_walk_charged_cells,
    input logic        i_walk_owed,

    // Data reads and their returns
    input  logic       i_read_valid,
    input  logic       i_read_ready,
    input  logic       i_read_rvalid,
    input  cell_data_t i_read_data,
    output logic       o_buffer_room,
    output logic       o_stream_room,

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
    output logic    o_return_tag
);

  localparam int BUFFER_DEPTH = 4;
  localparam int BUFFER_PTR_W = $clog2(BUFFER_DEPTH);
  localparam int BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int CELL_SHIFT = $clog2(CELL_BYTES);
  localparam int KEEP_SHIFT = $clog2(KEEP_W);
  localparam int FRAMES_W = 2;

  function automatic cell_count_t last_cell_of(length_t length_m1);
    return cell_count_t'(length_m1 >> CELL_SHIFT);
  endfunction

  function automatic logic [KEEP_W-1:0] last_keep_of(logic [KEEP_SHIFT-1:0] last_byte);
    logic [KEEP_W-1:0] keep;
    for (int byte_index = 0; byte_index < KEEP_W; byte_index++) begin
      keep[byte_index] = (byte_index <= int'(last_byte));
    end
    return keep;
  endfunction

  logic read_accept;
  logic buffer_room;

  assign read_accept = i_read_valid && i_read_ready;

  // Cell buffer

  cell_data_t                      cell_data_r    [BUFFER_DEPTH];
  logic       [  BUFFER_DEPTH-1:0] cell_tag_r;
  logic       [  BUFFER_DEPTH-1:0] cell_tag_nxt;
  logic       [  BUFFER_PTR_W-1:0] write_ptr_r;
  logic       [  BUFFER_PTR_W-1:0] write_ptr_nxt;
  logic       [  BUFFER_PTR_W-1:0] read_ptr_r;
  logic       [  BUFFER_PTR_W-1:0] read_ptr_nxt;
  logic       [BUFFER_COUNT_W-1:0] cell_count_r;
  logic       [BUFFER_COUNT_W-1:0] cell_count_nxt;
  logic       [BUFFER_COUNT_W-1:0] reserved_r;
  logic       [BUFFER_COUNT_W-1:0] reserved_nxt;
  logic                            pop;

  // One entry is reserved per accepted read, so a return always finds room
  assign buffer_room = reserved_r < BUFFER_COUNT_W'(BUFFER_DEPTH);

  always_comb begin
    cell_tag_nxt   = cell_tag_r;
    write_ptr_nxt  = write_ptr_r;
    read_ptr_nxt   = read_ptr_r;
    cell_count_nxt = cell_count_r;
    reserved_nxt   = reserved_r;

    if (i_read_rvalid) begin
      cell_tag_nxt[write_ptr_r] = i_walk_tag;
      write_ptr_nxt = write_ptr_r + BUFFER_PTR_W'(1);
    end
    if (pop) begin
      read_ptr_nxt = read_ptr_r + BUFFER_PTR_W'(1);
    end

    cell_count_nxt = cell_count_r + BUFFER_COUNT_W'(i_read_rvalid) - BUFFER_COUNT_W'(pop);
    reserved_nxt   = reserved_r + BUFFER_COUNT_W'(read_accept) - BUFFER_COUNT_W'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_tag_r   <= '0;
      write_ptr_r  <= '0;
      read_ptr_r   <= '0;
      cell_count_r <= '0;
      reserved_r   <= '0;
    end else begin
      cell_tag_r   <= cell_tag_nxt;
      write_ptr_r  <= write_ptr_nxt;
      read_ptr_r   <= read_ptr_nxt;
      cell_count_r <= cell_count_nxt;
      reserved_r   <= reserved_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_rvalid) begin
      cell_data_r[write_ptr_r] <= i_read_data;
    end
  end

  // Frame information for the stream

  // The walker moves on to the next grant while the previous frame drains,
  // so the stream keeps a copy of the previous walk's final information.
  logic                       prev_end_known_r;
  logic                       prev_writer_aborted_r;
  logic                       prev_error_r;
  length_t                    prev_length_m1_r;
  stream_t                    prev_stream_r;
  class_t                     prev_class_r;
  port_t                      prev_src_port_r;
  cell_count_t                prev_ingress_cells_r;
  logic                       prev_charge_cut_r;
  cell_count_t                prev_charged_cells_r;
  logic                       prev_owed_r;
  logic        [FRAMES_W-1:0] frames_r;
  logic        [FRAMES_W-1:0] frames_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_end_known_r      <= 1'b0;
      prev_writer_aborted_r <= 1'b0;
      prev_error_r          <= 1'b0;
      prev_length_m1_r      <= '0;
      prev_stream_r         <= '0;
      prev_class_r          <= '0;
      prev_src_port_r       <= '0;
      prev_ingress_cells_r  <= '0;
      prev_charge_cut_r     <= 1'b0;
      prev_charged_cells_r  <= '0;
      prev_owed_r           <= 1'b0;
    end else if (i_walk_start) begin
      prev_end_known_r      <= i_walk_end_known;
      prev_writer_aborted_r <= i_walk_writer_aborted;
      prev_error_r          <= i_walk_error;
      prev_length_m1_r      <= i_walk_length_m1;
      prev_stream_r         <= i_walk_stream;
      prev_class_r          <= i_walk_class;
      prev_src_port_r       <= i_walk_src_port;
      prev_ingress_cells_r  <= i_walk_ingress_cells;
      prev_charge_cut_r     <= i_walk_charge_cut;
      prev_charged_cells_r  <= i_walk_charged_cells;
      prev_owed_r           <= i_walk_owed;
    end
  end

  // Beat converter

  logic                         open_r;
  logic                         open_nxt;
  logic                         out_tag_r;
  logic                         out_tag_nxt;
  cell_count_t                  out_cell_r;
  cell_count_t                  out_cell_nxt;
  logic        [BEAT_IDX_W-1:0] out_beat_r;
  logic        [BEAT_IDX_W-1:0] out_beat_nxt;
  logic                         discard_r;
  logic                         discard_nxt;
  logic                         discard_tag_r;
  logic                         discard_tag_nxt;

  logic                         tx_valid_r;
  logic                         tx_valid_nxt;
  logic        [    BEAT_W-1:0] tx_data_r;
  logic        [    KEEP_W-1:0] tx_keep_r;
  logic                         tx_last_r;
  tx_user_t                     tx_user_r;
  charge_t                      tx_charge_r;
  logic                         tx_owed_r;
  logic                         tx_tag_r;
  charge_t                      beat_charge;

  logic                         head_valid;
  logic                         head_tag;
  logic                         head_drop;
  logic                         head_mine;
  logic                         frame_tag;
  logic                         frame_current;
  logic                         sel_end_known;
  logic                         sel_writer_aborted;
  logic                         sel_error;
  length_t                      sel_length_m1;
  stream_t                      sel_stream;
  class_t                       sel_class;
  port_t                        sel_src_port;
  cell_count_t                  sel_ingress_cells;
  logic                         sel_charge_cut;
  cell_count_t                  sel_charged_cells;
  logic                         sel_owed;
  logic                         at_last_beat;
  logic                         more_cells;
  logic                         early_beat;
  logic                         load_ok;
  logic                         last_taken;
  logic                         beat_emit;
  logic                         beat_filler;
  logic                         beat_last;
  logic                         beat_abort;
  logic        [    BEAT_W-1:0] beat_data;
  logic        [    KEEP_W-1:0] beat_keep;

  assign head_valid = (cell_count_r != '0);
  assign head_tag = cell_tag_r[read_ptr_r];
  assign head_drop = head_valid && discard_r && (head_tag == discard_tag_r);
  assign head_mine = head_valid && !head_drop && (!open_r || (head_tag == out_tag_r));

  // Select the information of the frame at the output
  assign frame_tag = open_r ? out_tag_r : head_tag;
  assign frame_current = (frame_tag == i_walk_tag);
  assign sel_end_known = frame_current ? i_walk_end_known : prev_end_known_r;
  assign sel_writer_aborted = frame_current ? i_walk_writer_aborted : prev_writer_aborted_r;
  assign sel_error = frame_current ? i_walk_error : prev_error_r;
  assign sel_length_m1 = frame_current ? i_walk_length_m1 : prev_length_m1_r;
  assign sel_stream = frame_current ? i_walk_stream : prev_stream_r;
  assign sel_class = frame_current ? i_walk_class : prev_class_r;
  assign sel_src_port = frame_current ? i_walk_src_port : prev_src_port_r;
  assign sel_ingress_cells = frame_current ? i_walk_ingress_cells : prev_ingress_cells_r;
  assign sel_charge_cut = frame_current ? i_walk_charge_cut : prev_charge_cut_r;
  assign sel_charged_cells = frame_current ? i_walk_charged_cells : prev_charged_cells_r;
  assign sel_owed = frame_current ? i_walk_owed : prev_owed_r;

  // Return every cell charged to the copy, unless its writer end returns them. A cut
  // copy was charged for more cells than it sends, so it returns its own count.
  always_comb begin
    beat_charge.queue_id = queue_of(port_t'(PORT), sel_class);
    beat_charge.src_port = sel_src_port;
    beat_charge.cells = '0;
    if (sel_end_known) begin
      beat_charge.cells = sel_charge_cut ? sel_charged_cells :
          last_cell_of(sel_length_m1) + cell_count_t'(1);
    end
    beat_charge.ingress_cells = sel_ingress_cells;
  end

  assign at_last_beat = (out_cell_r == last_cell_of(
      sel_length_m1
  )) && (out_beat_r == sel_length_m1[CELL_SHIFT-1:KEEP_SHIFT]);

  // A frame of unknown length is always the current walk's, and a cell is
  // not its last once the writer has committed the next one.
  assign more_cells = (out_cell_r + cell_count_t'(1)) < i_walk_commit;

  // Send a beat of such a frame ahead of the next commit when it cannot end the frame. An abort or
  // a cut ends a copy with a whole cell. The head cell of a cut-through frame is never its last,
  // nor is any cell stored before the writer places the frame's last cell.
  assign early_beat = (out_beat_r != BEAT_IDX_W'(BEATS_PER_CELL - 1))
                    && ((out_cell_r == '0) || i_walk_writer_open);

  assign load_ok = !tx_valid_r || i_tx_tready;
  assign last_taken = tx_valid_r && i_tx_tready && tx_last_r;

  always_comb begin
    beat_emit   = 1'b0;
    beat_filler = 1'b0;
    beat_last   = 1'b0;
    beat_abort  = 1'b0;
    pop         = 1'b0;

    if (head_drop) begin
      pop = 1'b1;
    end else if (sel_error && (head_mine || open_r)) begin
      // End a frame with a broken chain on its next beat
      beat_emit   = load_ok;
      beat_filler = !head_mine;
      beat_last   = 1'b1;
      beat_abort  = 1'b1;
      pop         = load_ok && head_mine;
    end else if (head_mine && (sel_end_known || more_cells || early_beat)) begin
      beat_emit  = load_ok;
      beat_last  = sel_end_known && at_last_beat;
      beat_abort = beat_last && sel_writer_aborted;
      pop        = load_ok && (beat_last || (out_beat_r == BEAT_IDX_W'(BEATS_PER_CELL - 1)));
    end
  end

  assign beat_data = beat_filler ? '0 : cell_data_r[read_ptr_r][out_beat_r*BEAT_W+:BEAT_W];
  assign beat_keep = (beat_last && !sel_error) ? last_keep_of(sel_length_m1[KEEP_SHIFT-1:0]) : '1;

  always_comb begin
    open_nxt        = open_r;
    out_tag_nxt     = out_tag_r;
    out_cell_nxt    = out_cell_r;
    out_beat_nxt    = out_beat_r;
    discard_nxt     = discard_r;
    discard_tag_nxt = discard_tag_r;
    frames_nxt      = frames_r;
    tx_valid_nxt    = tx_valid_r && !i_tx_tready;

    // Leave discard at the first cell of the next frame
    if (discard_r && head_valid && (head_tag != discard_tag_r)) begin
      discard_nxt = 1'b0;
    end

    // Step through the frame
    if (beat_emit) begin
      tx_valid_nxt = 1'b1;
      if (beat_last) begin
        open_nxt     = 1'b0;
        out_cell_nxt = '0;
        out_beat_nxt = '0;
        if (sel_error) begin
          discard_nxt     = 1'b1;
          discard_tag_nxt = frame_tag;
        end
      end else begin
        open_nxt    = 1'b1;
        out_tag_nxt = frame_tag;
        if (out_beat_r == BEAT_IDX_W'(BEATS_PER_CELL - 1)) begin
          out_beat_nxt = '0;
          out_cell_nxt = out_cell_r + cell_count_t'(1);
        end else begin
          out_beat_nxt = out_beat_r + BEAT_IDX_W'(1);
        end
      end
    end

    // Count frames from the grant until their last beat is taken. A frame whose last beat waits in
    // the output register still owes its return, and the one-bit walk tag names it only while at
    // most two frames are counted.
    frames_nxt = frames_r + FRAMES_W'(i_walk_start) - FRAMES_W'(last_taken);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= 1'b0;
      out_tag_r     <= 1'b0;
      out_cell_r    <= '0;
      out_beat_r    <= '0;
      discard_r     <= 1'b0;
      discard_tag_r <= 1'b0;
      frames_r      <= '0;
      tx_valid_r    <= 1'b0;
    end else begin
      open_r        <= open_nxt;
      out_tag_r     <= out_tag_nxt;
      out_cell_r    <= out_cell_nxt;
      out_beat_r    <= out_beat_nxt;
      discard_r     <= discard_nxt;
      discard_tag_r <= discard_tag_nxt;
      frames_r      <= frames_nxt;
      tx_valid_r    <= tx_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_emit) begin
      tx_data_r   <= beat_data;
      tx_keep_r   <= beat_keep;
      tx_last_r   <= beat_last;
      tx_user_r   <= '{stream: sel_stream, class_id: sel_class, abort: beat_abort};
      tx_charge_r <= beat_charge;
      tx_owed_r   <= sel_owed;
      tx_tag_r    <= frame_tag;
    end
  end

  assign o_tx_tvalid = tx_valid_r;
  assign o_tx_tdata = tx_data_r;
  assign o_tx_tkeep = tx_keep_r;
  assign o_tx_tlast = tx_last_r;
  assign o_tx_tuser = tx_user_r;

  assign o_return_valid = last_taken && !tx_owed_r;
  assign o_return = tx_charge_r;
  assign o_return_tag = tx_tag_r;

  assign o_buffer_room = buffer_room;

  // Report room for the information of one more frame
  assign o_stream_room = (frames_r <= FRAMES_W'(1));

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  // Cell buffer
  a_buffer_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    cell_count_r <= reserved_r && reserved_r <= BUFFER_COUNT_W'(BUFFER_DEPTH))
  else $error("%m: cell buffer overflow");

  a_buffer_return_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_read_rvalid |-> cell_count_r < reserved_r || pop)
  else $error("%m: data return without a reserved entry");

  a_pop_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) pop |-> head_valid)
  else $error("%m: pop of an empty cell buffer");


  a_frames_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) frames_r <= FRAMES_W'(2))
  else $error("%m: more than two frames in the stream");

  // A walk may start only when at most one older frame still owes its return
  a_start_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_walk_start |-> frames_r <= FRAMES_W'(1))
  else $error("%m: walk started while two frames owe their returns");

  // Egress stream
  a_tx_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_tx_tvalid && !i_tx_tready |=> o_tx_tvalid && $stable(
      {o_tx_tdata, o_tx_tkeep, o_tx_tlast, o_tx_tuser}
  ))
  else $error("%m: stream beat dropped or changed under backpressure");

  logic [KEEP_W-1:0] keep_gaps;

  assign keep_gaps = o_tx_tkeep & (o_tx_tkeep + KEEP_W'(1));

  a_tx_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_tx_tvalid |-> (o_tx_tlast ? (o_tx_tkeep[0] && (keep_gaps == '0)) : (o_tx_tkeep == '1)))
  else $error("%m: tkeep not contiguous from byte 0");

  a_tx_abort_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_tx_tvalid && o_tx_tuser.abort |-> o_tx_tlast)
  else $error("%m: abort on a beat other than the last");
`endif

endmodule
