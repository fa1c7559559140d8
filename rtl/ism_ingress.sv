// Ingress cell assembly

module ism_ingress
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,
    input length_t i_max_length,

    // Beat stream
    input  logic                  i_rx_tvalid,
    output logic                  o_rx_tready,
    input  logic     [BEAT_W-1:0] i_rx_tdata,
    input  logic     [KEEP_W-1:0] i_rx_tkeep,
    input  logic                  i_rx_tlast,
    input  rx_user_t              i_rx_tuser,

    // Cells to the write pipeline
    output logic       o_cell_valid,
    input  logic       i_cell_ready,
    output cell_data_t o_cell_data,
    output cell_info_t o_cell_info,
    // Maximum length in force at the cell's frame's first beat, which no later beat exceeds
    output length_t    o_cell_limit,

    // Error pulse {error bit, over length, tkeep gap}
    output logic [2:0] o_error
);

  // The cell under assembly is written in place into the free FIFO slot at the write pointer
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int BEAT_BYTE_W = $clog2(KEEP_W + 1);
  localparam int BEAT_SHIFT = $clog2(KEEP_W);

  typedef logic [FIFO_PTR_W-1:0] fifo_ptr_t;
  typedef logic [FIFO_COUNT_W-1:0] fifo_count_t;

  // Cell FIFO storage
  cell_data_t                    fifo_data_r     [FIFO_DEPTH];
  cell_info_t                    fifo_info_r     [FIFO_DEPTH];
  length_t                       fifo_limit_r    [FIFO_DEPTH];

  // Control state
  fifo_ptr_t                     write_ptr_r;
  fifo_ptr_t                     write_ptr_nxt;
  fifo_ptr_t                     read_ptr_r;
  fifo_ptr_t                     read_ptr_nxt;
  fifo_count_t                   count_r;
  fifo_count_t                   count_nxt;
  logic        [ BEAT_IDX_W-1:0] beat_r;
  logic        [ BEAT_IDX_W-1:0] beat_nxt;
  logic                          first_cell_r;
  logic                          first_cell_nxt;
  logic                          drop_r;
  logic                          drop_nxt;
  length_t                       length_r;
  length_t                       length_nxt;
  length_t                       limit_r;
  length_t                       limit_nxt;
  length_t                       first_limit_r;
  length_t                       first_limit_nxt;
  rx_user_t                      user_r;
  rx_user_t                      user_nxt;
  logic        [            2:0] error_r;
  logic        [            2:0] error_nxt;

  // Beat decode
  logic                          beat_fire;
  logic                          beat_take;
  logic                          first_beat;
  rx_user_t                      frame_user;
  logic        [BEAT_BYTE_W-1:0] beat_bytes;
  logic                          keep_ok;
  length_t                       frame_bytes;
  length_t                       frame_limit;
  logic        [      LEN_W : 0] headroom;
  logic                          keep_gap;
  logic                          over_length;
  logic                          error_bit;
  logic                          beat_bad;
  logic                          cell_end;
  logic                          cell_push;
  logic                          cell_pop;
  cell_info_t                    push_info;

  // Accept beats unless the FIFO is full. Dropped beats need no slot.
  assign o_rx_tready = i_open && (drop_r || (count_r != FIFO_COUNT_W'(FIFO_DEPTH)));
  assign beat_fire   = i_rx_tvalid && o_rx_tready;
  assign beat_take   = beat_fire && !drop_r;

  // Classify the beat
  assign first_beat  = first_cell_r && (beat_r == '0);
  assign frame_user  = first_beat ? i_rx_tuser : user_r;
  assign beat_bytes  = i_rx_tlast ? BEAT_BYTE_W'($countones(i_rx_tkeep)) : BEAT_BYTE_W'(KEEP_W);

  always_comb begin
    if (i_rx_tlast) begin
      keep_ok = (i_rx_tkeep != '0) && ((i_rx_tkeep & (i_rx_tkeep + KEEP_W'(1))) == '0);
    end else begin
      keep_ok = (i_rx_tkeep == '1);
    end
  end

  assign frame_bytes = (first_beat ? '0 : length_r) + LEN_W'(beat_bytes);
  assign keep_gap    = !keep_ok;

  // Hold a frame to the maximum at its first beat, lowered by any later commit but never
  // raised, so that the queue can export that first maximum as a bound of the frame
  assign frame_limit = first_beat ? i_max_length : limit_r;

  // Compare the beat with the room left rather than the sum, so tkeep reaches the
  // verdict through the byte count alone. A negative room means the limit fell.
  assign headroom    = {1'b0, frame_limit} - (first_beat ? '0 : {1'b0, length_r});
  assign over_length = headroom[LEN_W] || ((LEN_W + 1)'(beat_bytes) > headroom);
  assign error_bit   = i_rx_tlast && i_rx_tuser.error;
  assign beat_bad    = keep_gap || over_length || error_bit;

  // A bad beat closes the cell in progress, which may hold no valid byte
  assign cell_end    = beat_bad || i_rx_tlast || (beat_r == BEAT_IDX_W'(BEATS_PER_CELL - 1));
  assign cell_push   = beat_take && cell_end;
  assign cell_pop    = o_cell_valid && i_cell_ready;

  always_comb begin
    push_info        = '0;
    push_info.first  = first_cell_r;
    push_info.last   = i_rx_tlast || beat_bad;
    push_info.bad    = beat_bad;
    push_info.bytes  = CELL_BYTE_W'({beat_r, BEAT_SHIFT'(0)}) + CELL_BYTE_W'(beat_bytes);
    push_info.length = frame_bytes;
    push_info.user   = frame_user;
  end

  // Next state
  always_comb begin
    write_ptr_nxt   = write_ptr_r;
    read_ptr_nxt    = read_ptr_r;
    count_nxt       = count_r;
    beat_nxt        = beat_r;
    first_cell_nxt  = first_cell_r;
    drop_nxt        = drop_r;
    length_nxt      = length_r;
    limit_nxt       = (limit_r < i_max_length) ? limit_r : i_max_length;
    first_limit_nxt = first_limit_r;
    user_nxt        = user_r;
    error_nxt       = '0;

    // Assemble beats
    if (beat_take && first_beat) begin
      limit_nxt       = i_max_length;
      first_limit_nxt = i_max_length;
    end

    if (beat_take) begin
      length_nxt = frame_bytes;
      user_nxt   = frame_user;
      error_nxt  = {error_bit, over_length, keep_gap};
      if (cell_end) begin
        beat_nxt       = '0;
        first_cell_nxt = push_info.last;
        drop_nxt       = beat_bad && !i_rx_tlast;
        write_ptr_nxt  = write_ptr_r + FIFO_PTR_W'(1);
      end else begin
        beat_nxt = beat_r + BEAT_IDX_W'(1);
      end
    end

    // Skip the rest of a bad frame
    if (beat_fire && drop_r && i_rx_tlast) begin
      drop_nxt = 1'b0;
    end

    // Hand cells out
    if (cell_pop) begin
      read_ptr_nxt = read_ptr_r + FIFO_PTR_W'(1);
    end

    count_nxt = count_r + FIFO_COUNT_W'(cell_push) - FIFO_COUNT_W'(cell_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r   <= '0;
      read_ptr_r    <= '0;
      count_r       <= '0;
      beat_r        <= '0;
      first_cell_r  <= 1'b1;
      drop_r        <= 1'b0;
      length_r      <= '0;
      limit_r       <= '0;
      first_limit_r <= '0;
      user_r        <= '0;
      error_r       <= '0;
    end else begin
      write_ptr_r   <= write_ptr_nxt;
      read_ptr_r    <= read_ptr_nxt;
      count_r       <= count_nxt;
      beat_r        <= beat_nxt;
      first_cell_r  <= first_cell_nxt;
      drop_r        <= drop_nxt;
      length_r      <= length_nxt;
      limit_r       <= limit_nxt;
      first_limit_r <= first_limit_nxt;
      user_r        <= user_nxt;
      error_r       <= error_nxt;
    end
  end

  // Write beats and cell info into the open slot. The info is written on every beat
  // and the last beat's copy is kept, so the late bad verdict drives no enable.
  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      fifo_data_r[write_ptr_r][beat_r*BEAT_W+:BEAT_W] <= i_rx_tdata;
      fifo_info_r[write_ptr_r] <= push_info;
      fifo_limit_r[write_ptr_r] <= first_beat ? i_max_length : first_limit_r;
    end
  end

  assign o_cell_valid = (count_r != '0);
  assign o_cell_data  = fifo_data_r[read_ptr_r];
  assign o_cell_info  = fifo_info_r[read_ptr_r];
  assign o_cell_limit = fifo_limit_r[read_ptr_r];
  assign o_error      = error_r;

`ifndef SYNTHESIS

  // Hold the checks off in reset and until the first reset, as nothing is defined before it
  logic reset_seen;
  logic check_off;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(reset_seen)
  );

  assign check_off = !i_rst_n || !reset_seen;

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (check_off)
    cell_push |-> count_r < FIFO_COUNT_W'(FIFO_DEPTH))
  else $error("%m: cell FIFO overflow");

  a_fifo_count_range :
  assert property (@(posedge i_clk) disable iff (check_off) count_r <= FIFO_COUNT_W'(FIFO_DEPTH))
  else $error("%m: cell FIFO count out of range");

  a_fifo_pointers :
  assert property (@(posedge i_clk) disable iff (check_off)
    (write_ptr_r - read_ptr_r) == count_r[FIFO_PTR_W-1:0])
  else $error("%m: cell FIFO pointers disagree with the count");

  a_cell_stable :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_cell_valid && !i_cell_ready |=> o_cell_valid && $stable(
      o_cell_data
  ) && $stable(
      o_cell_info
  ))
  else $error("%m: cell changed before it was taken");

  a_bad_is_last :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_cell_valid && o_cell_info.bad |-> o_cell_info.last)
  else $error("%m: bad cell not marked last");

  a_frame_within_first_limit :
  assert property (@(posedge i_clk) disable iff (check_off)
    beat_take && !over_length |-> frame_bytes <= (first_beat ? i_max_length : first_limit_r))
  else $error("%m: frame grew past the maximum length of its first beat");

  a_closed_no_ready :
  assert property (@(posedge i_clk) disable iff (check_off) !i_open |-> !o_rx_tready)
  else $error("%m: ready while closed");

  a_input_known :
  assert property (@(posedge i_clk) disable iff (check_off) !$isunknown(
      {i_rx_tvalid, i_cell_ready}
  ))
  else $error("%m: unknown handshake input");

`endif

endmodule
