// Frame-state read-modify-write pipeline

module ism_queue_frame_state
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Grant of a shared copy, always taken
    input  logic                  i_grant_valid,
    input  page_t                 i_grant_head,
    input  port_t                 i_grant_port,
    input  logic                  i_grant_cut,
    output logic  [NUM_PORTS-1:0] o_lone_valid,
    output logic  [NUM_PORTS-1:0] o_lone,

    // Writer end
    input  logic  i_writer_valid,
    input  page_t i_writer_head,
    input  logic  i_writer_aborted,
    output logic  o_writer_ready,

    // Enqueue: init of a shared frame, or a dropped copy
    input  logic      i_enqueue_pending,
    input  logic      i_enqueue_valid,
    input  logic      i_enqueue_init,
    input  logic      i_enqueue_direct,
    input  page_t     i_enqueue_head,
    input  refcount_t i_enqueue_refcount,
    input  logic      i_enqueue_writing,
    output logic      o_enqueue_ready,

    // Walker finish
    input  logic  [NUM_PORTS-1:0] i_finish_valid,
    input  page_t [NUM_PORTS-1:0] i_finish_head,
    input  logic  [NUM_PORTS-1:0] i_finish_aborted,
    input  logic  [NUM_PORTS-1:0] i_finish_uncut,
    output logic  [NUM_PORTS-1:0] o_finish_ready,

    // Flush of one copy, or the release of an unshared frame
    input  logic  i_flush_valid,
    input  page_t i_flush_head,
    input  logic  i_flush_direct,
    output logic  o_flush_ready,
    input  logic  i_flush_first,
    input  logic  i_enqueue_hold,

    // Release requests, and counts of held finishes that will release
    input  logic  i_release_room,
    input  logic  i_count_room,
    output logic  o_release_valid,
    output logic  o_release_counted,
    output logic  o_count_valid,
    output page_t o_release_head,
    output logic  o_release_head_only
);

  // Several frame states share one memory word, because the two-port macros are shallow
  localparam int STATE_W = $bits(frame_state_t);
  localparam int LANES = 8;
  localparam int LANE_W = $clog2(LANES);
  localparam int WORDS = NUM_PAGES / LANES;
  localparam int WORD_ADDR_W = PAGE_W - LANE_W;
  localparam int WORD_W = LANES * STATE_W;

  // Cycles a finish may wait before it takes the slot of a writer end or an enqueue
  localparam int FINISH_PATIENCE = 3;
  localparam int FINISH_WAIT_W = $clog2(FINISH_PATIENCE + 1);

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef frame_state_t [LANES-1:0] word_t;

  typedef enum logic [3:0] {
    OP_GRANT,
    OP_FINISH,
    OP_WRITER_END,
    OP_INIT,
    OP_DROP,
    OP_RELEASE,
    OP_FLUSH,
    OP_PEEK,
    OP_WRITER_PEEK
  } op_e;

  // Operation chosen this cycle
  logic                             op_valid;
  op_e                              op_kind;
  page_t                            op_head;
  port_t                            op_port;
  logic                             op_aborted;
  logic                             op_access;
  logic                             finish_slot;
  logic         [    NUM_PORTS-1:0] finish_pick;
  logic         [    NUM_PORTS-1:0] finish_want;
  logic         [    NUM_PORTS-1:0] finish_fresh;
  logic         [    NUM_PORTS-1:0] finish_choice;
  port_t                            finish_port;
  logic                             finish_any;
  port_t                            finish_last_r;
  logic         [FINISH_WAIT_W-1:0] finish_wait_r;
  logic                             finish_urgent;

  // Peeks at walker finishes held for release room
  logic                             peek_slot;
  logic         [    NUM_PORTS-1:0] peek_want;
  logic         [    NUM_PORTS-1:0] peek_busy;
  logic         [    NUM_PORTS-1:0] peek_held_r;
  logic         [    NUM_PORTS-1:0] peek_held_nxt;
  port_t                            peek_port;
  logic                             peek_any;
  logic         [    NUM_PORTS-1:0] counted_r;
  logic         [    NUM_PORTS-1:0] counted_nxt;
  logic         [    NUM_PORTS-1:0] late_ack_r;
  logic         [    NUM_PORTS-1:0] late_ack_nxt;
  logic         [    NUM_PORTS-1:0] late_ack_emit;
  logic                             s1_counted;
  logic                             writer_peek_want;
  logic                             writer_peek_busy;
  logic                             writer_peek_held_r;
  logic                             writer_peeked_r;
  logic                             writer_counted_r;

  // Read stage
  logic                             s0_valid_r;
  op_e                              s0_kind_r;
  page_t                            s0_head_r;
  port_t                            s0_port_r;
  logic                             s0_aborted_r;
  refcount_t                        s0_refcount_r;
  logic                             s0_writing_r;
  logic                             s0_access_r;

  // Modify stage
  logic                             s1_valid_r;
  op_e                              s1_kind_r;
  page_t                            s1_head_r;
  port_t                            s1_port_r;
  logic                             s1_aborted_r;
  refcount_t                        s1_refcount_r;
  logic                             s1_writing_r;
  logic                             s1_access_r;
  logic                             s1_near_r;
  logic                             s1_far_r;
  word_t                            base_word;
  word_t                            modified_word;
  frame_state_t                     current;
  frame_state_t                     updated;
  logic                             release_now;
  logic                             count_now;
  logic                             lone_now;
  logic                             underflow;

  // Write stage, and the word written at the last edge
  logic                             s2_write_r;
  word_addr_t                       s2_addr_r;
  word_t                            s2_word_r;
  word_t                            s3_word_r;

  // Outputs
  logic                             release_valid_r;
  logic                             release_counted_r;
  logic                             count_valid_r;
  page_t                            release_head_r;
  logic                             release_head_only_r;
  logic         [    NUM_PORTS-1:0] lone_valid_r;
  logic                             lone_r;

  // Memory
  logic         [       WORD_W-1:0] read_data;

  // Pick the finishing walker round robin
  always_comb begin
    logic [2*NUM_PORTS-1:0] doubled;
    logic [2*NUM_PORTS-1:0] masked;
    logic                   found;
    doubled     = {finish_choice, finish_choice};
    masked      = '0;
    finish_port = '0;
    found       = 1'b0;
    for (int index = 0; index < 2 * NUM_PORTS; index++) begin
      masked[index] = doubled[index] && (index > int'(finish_last_r));
    end
    for (int index = 0; index < 2 * NUM_PORTS; index++) begin
      if (masked[index] && !found) begin
        found       = 1'b1;
        finish_port = PORT_W'(index % NUM_PORTS);
      end
    end
  end

  // Test for any finish request rather than the round robin's pick, to keep the pick off the
  // flush handshake
  assign finish_want = i_finish_valid & ~peek_busy;
  assign finish_any = (finish_want != '0);

  // Take finishes whose frames are not counted yet before those already counted
  assign finish_fresh = finish_want & ~counted_r;
  assign finish_choice = (finish_fresh != '0) ? finish_fresh : finish_want;

  // Arbitrate: grant, writer end, enqueue, then walkers. The flush slot comes first, and
  // the flush unit holds grants off it.
  // A finish that has waited too long goes ahead of the writer end and the enqueue, so that its
  // frame is counted soon after the copy's charges come back.
  assign finish_urgent = (finish_wait_r == FINISH_WAIT_W'(FINISH_PATIENCE));
  assign o_writer_ready = !i_grant_valid && i_release_room && !i_flush_first && !finish_urgent;
  assign o_enqueue_ready = !i_grant_valid && !i_writer_valid && i_release_room && !i_enqueue_hold &&
      !finish_urgent;
  assign finish_slot = !i_grant_valid && (finish_urgent || (!i_writer_valid && !i_enqueue_pending)) &&
      i_release_room && !i_flush_first && (late_ack_r == '0);

  always_comb begin
    finish_pick = '0;
    if (finish_slot && finish_any) begin
      finish_pick[finish_port] = 1'b1;
    end
  end

  // Mark the ports whose finish a peek still holds, a cycle ahead to keep the finish handshake
  // short
  always_comb begin
    peek_held_nxt = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if ((op_valid && (op_kind == OP_PEEK) && (op_port == PORT_W'(port))) ||
          (s0_valid_r && (s0_kind_r == OP_PEEK) && (s0_port_r == PORT_W'(port)))) begin
        peek_held_nxt[port] = 1'b1;
      end
    end
  end

  assign peek_busy = late_ack_r | peek_held_r;

  // While release room is short, peek at each held finish that is not cut. A peek that finds
  // other references left takes the finish, and its walker is answered once the flush slot is
  // clear. A peek that finds the last reference counts the frame now and leaves the finish
  // waiting for room, because the frame's pages must reach the shared use while reclaim is busy.
  assign peek_slot = !i_grant_valid && !i_release_room && i_count_room;
  assign peek_want = i_finish_valid & i_finish_uncut & ~peek_busy & ~counted_r;
  assign peek_any = (peek_want != '0);

  // Peek at a held writer end the same way, first. It is never taken by a peek: it is looked at
  // again only after a peek has taken a finish, which may have left the writer the last reference.
  assign writer_peek_busy = writer_peek_held_r;
  assign writer_peek_want = i_writer_valid && !writer_peeked_r && !writer_counted_r && !writer_peek_busy;

  always_comb begin
    logic found;
    peek_port = '0;
    found     = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (peek_want[port] && !found) begin
        found     = 1'b1;
        peek_port = PORT_W'(port);
      end
    end
  end

  // Answer one peeked finish a cycle, never in the flush slot
  always_comb begin
    logic found;
    late_ack_emit = '0;
    found         = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (late_ack_r[port] && !found && !i_flush_first) begin
        found               = 1'b1;
        late_ack_emit[port] = 1'b1;
      end
    end
  end

  assign o_finish_ready = finish_pick | late_ack_emit;

  // Flushes take their own slot, and otherwise the slots that no walker wants
  assign o_flush_ready  = i_flush_first ? i_release_room : (finish_slot && !finish_any);

  always_comb begin
    op_valid   = 1'b1;
    op_kind    = OP_GRANT;
    op_head    = i_grant_head;
    op_port    = i_grant_port;
    op_aborted = 1'b0;
    if (i_grant_valid) begin
      op_kind    = OP_GRANT;
      op_aborted = i_grant_cut;
    end else if (i_writer_valid && o_writer_ready) begin
      op_kind    = OP_WRITER_END;
      op_head    = i_writer_head;
      op_aborted = i_writer_aborted;
    end else if (i_enqueue_valid && o_enqueue_ready) begin
      op_head = i_enqueue_head;
      if (i_enqueue_init) begin
        op_kind = OP_INIT;
      end else if (i_enqueue_direct) begin
        op_kind = OP_RELEASE;
      end else begin
        op_kind = OP_DROP;
      end
    end else if (finish_slot && finish_any) begin
      op_kind = OP_FINISH;
      op_port = finish_port;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (finish_port == PORT_W'(port)) begin
          op_head    = i_finish_head[port];
          op_aborted = i_finish_aborted[port];
        end
      end
    end else if (i_flush_valid && o_flush_ready) begin
      op_head = i_flush_head;
      op_kind = i_flush_direct ? OP_RELEASE : OP_FLUSH;
    end else if (peek_slot && writer_peek_want) begin
      op_kind = OP_WRITER_PEEK;
      op_head = i_writer_head;
    end else if (peek_slot && peek_any) begin
      op_kind = OP_PEEK;
      op_port = peek_port;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (peek_port == PORT_W'(port)) begin
          op_head    = i_finish_head[port];
          op_aborted = i_finish_aborted[port];
        end
      end
    end else begin
      op_valid = 1'b0;
    end
  end

  // Every operation but a direct release rewrites its whole word, an init included
  assign op_access = (op_kind != OP_RELEASE);

  // Register the operation, which then drives the read address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r    <= 1'b0;
      s1_valid_r    <= 1'b0;
      s2_write_r    <= 1'b0;
      finish_last_r <= PORT_W'(NUM_PORTS - 1);
      finish_wait_r <= '0;
    end else begin
      s0_valid_r <= op_valid;
      s1_valid_r <= s0_valid_r;
      s2_write_r <= s1_valid_r && s1_access_r;
      if (finish_pick != '0) begin
        finish_last_r <= finish_port;
      end
      if ((finish_pick != '0) || !finish_any || !i_release_room) begin
        finish_wait_r <= '0;
      end else if (!finish_urgent) begin
        finish_wait_r <= finish_wait_r + FINISH_WAIT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s0_kind_r     <= op_kind;
    s0_head_r     <= op_head;
    s0_port_r     <= op_port;
    s0_aborted_r  <= op_aborted;
    s0_refcount_r <= i_enqueue_refcount;
    s0_writing_r  <= i_enqueue_writing;
    s0_access_r   <= op_access;
  end

  // Flag the words still on their way into memory when this read is made.
  // A read that meets the write of its word gets the old value, so both the
  // word being modified and the word being written must be forwarded.
  always_ff @(posedge i_clk) begin
    s1_kind_r <= s0_kind_r;
    s1_head_r <= s0_head_r;
    s1_port_r <= s0_port_r;
    s1_aborted_r <= s0_aborted_r;
    s1_refcount_r <= s0_refcount_r;
    s1_writing_r <= s0_writing_r;
    s1_access_r <= s0_access_r;
    s1_near_r     <= s1_valid_r && s1_access_r && (s1_head_r[PAGE_W-1:LANE_W] == s0_head_r[PAGE_W-1:LANE_W]);
    s1_far_r <= s2_write_r && (s2_addr_r == s0_head_r[PAGE_W-1:LANE_W]);
  end

  // Modify the newest copy of the word
  always_comb begin
    if (s1_near_r) begin
      base_word = s2_word_r;
    end else if (s1_far_r) begin
      base_word = s3_word_r;
    end else begin
      base_word = word_t'(read_data);
    end
  end

  assign current = base_word[s1_head_r[LANE_W-1:0]];

  always_comb begin
    updated     = current;
    release_now = 1'b0;
    count_now   = 1'b0;
    lone_now    = (current.refcount - REFCOUNT_W'(current.writing)) == REFCOUNT_W'(1);
    underflow   = 1'b0;
    unique case (s1_kind_r)
      // A copy cut by admission is never lone, because the frame holds cells past its cut
      OP_GRANT: begin
        updated.lone = lone_now && !s1_aborted_r;
      end
      OP_FINISH, OP_DROP, OP_FLUSH: begin
        updated.refcount = current.refcount - REFCOUNT_W'(1);
        updated.aborted  = current.aborted || s1_aborted_r;
        release_now      = (current.refcount == REFCOUNT_W'(1)) && !current.writing;
        underflow        = (current.refcount == '0);
      end
      OP_WRITER_END: begin
        updated.refcount = current.refcount - REFCOUNT_W'(1);
        updated.writing  = 1'b0;
        updated.aborted  = current.aborted || s1_aborted_r;
        release_now      = (current.refcount == REFCOUNT_W'(1));
        underflow        = (current.refcount == '0) || !current.writing;
      end
      OP_INIT: begin
        updated.refcount = s1_refcount_r;
        updated.writing  = s1_writing_r;
        updated.aborted  = 1'b0;
        updated.lone     = 1'b0;
      end
      OP_RELEASE: begin
        updated.lone = 1'b0;
        release_now  = 1'b1;
      end
      OP_WRITER_PEEK: begin
        count_now = (current.refcount == REFCOUNT_W'(1)) && current.writing;
        underflow = (current.refcount == '0) || !current.writing;
      end
      // Take the finish unless it holds the last reference
      OP_PEEK: begin
        count_now = (current.refcount == REFCOUNT_W'(1)) && !current.writing;
        underflow = (current.refcount == '0);
        if (!count_now) begin
          updated.refcount = current.refcount - REFCOUNT_W'(1);
          updated.aborted  = current.aborted || s1_aborted_r;
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    modified_word                        = base_word;
    modified_word[s1_head_r[LANE_W-1:0]] = updated;
  end

  // Write the whole word back from a register
  always_ff @(posedge i_clk) begin
    s2_addr_r <= s1_head_r[PAGE_W-1:LANE_W];
    s2_word_r <= modified_word;
    s3_word_r <= s2_word_r;
  end

  ism_sram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_state (
      .i_clk         (i_clk),
      .i_read_enable (s0_valid_r && s0_access_r),
      .i_read_addr   (s0_head_r[PAGE_W-1:LANE_W]),
      .o_read_data   (read_data),
      .i_write_enable(s2_write_r),
      .i_write_addr  (s2_addr_r),
      .i_write_data  (s2_word_r)
  );

  // Track counted and peeked finishes and writer ends
  always_comb begin
    s1_counted = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (s1_port_r == PORT_W'(port)) begin
        s1_counted = counted_r[port];
      end
    end
    if (s1_kind_r == OP_WRITER_END) begin
      s1_counted = writer_counted_r;
    end
  end

  always_comb begin
    counted_nxt  = counted_r;
    late_ack_nxt = late_ack_r & ~late_ack_emit;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (s1_valid_r && (s1_port_r == PORT_W'(port))) begin
        if (s1_kind_r == OP_FINISH) begin
          counted_nxt[port] = 1'b0;
        end
        if ((s1_kind_r == OP_PEEK) && count_now) begin
          counted_nxt[port] = 1'b1;
        end
        if ((s1_kind_r == OP_PEEK) && !count_now) begin
          late_ack_nxt[port] = 1'b1;
        end
      end
    end
  end

  // Register the results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r    <= 1'b0;
      count_valid_r      <= 1'b0;
      counted_r          <= '0;
      late_ack_r         <= '0;
      writer_peeked_r    <= 1'b0;
      writer_counted_r   <= 1'b0;
      peek_held_r        <= '0;
      writer_peek_held_r <= 1'b0;
      lone_valid_r       <= '0;
    end else begin
      release_valid_r <= s1_valid_r && release_now;
      count_valid_r   <= s1_valid_r && ((s1_kind_r == OP_PEEK) || (s1_kind_r == OP_WRITER_PEEK)) && count_now;
      counted_r <= counted_nxt;
      late_ack_r <= late_ack_nxt;
      peek_held_r <= peek_held_nxt;
      writer_peek_held_r <= (op_valid && (op_kind == OP_WRITER_PEEK)) ||
          (s0_valid_r && (s0_kind_r == OP_WRITER_PEEK));
      if (s1_valid_r && (s1_kind_r == OP_WRITER_END)) begin
        writer_counted_r <= 1'b0;
      end else if (s1_valid_r && (s1_kind_r == OP_WRITER_PEEK) && count_now) begin
        writer_counted_r <= 1'b1;
      end
      // Look at the writer end again after any finish peek, which may have taken a reference
      if (i_release_room || (s1_valid_r && (s1_kind_r == OP_PEEK))) begin
        writer_peeked_r <= 1'b0;
      end else if (op_valid && (op_kind == OP_WRITER_PEEK)) begin
        writer_peeked_r <= 1'b1;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        lone_valid_r[port] <= s1_valid_r && (s1_kind_r == OP_GRANT) && (s1_port_r == PORT_W'(port));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    release_head_r      <= s1_head_r;
    release_counted_r   <= s1_counted && ((s1_kind_r == OP_FINISH) || (s1_kind_r == OP_WRITER_END));
    release_head_only_r <= updated.lone && (s1_kind_r != OP_RELEASE);
    lone_r              <= lone_now && !s1_aborted_r;
  end

  assign o_release_valid     = release_valid_r;
  assign o_release_counted   = release_counted_r;
  assign o_count_valid       = count_valid_r;
  assign o_release_head      = release_head_r;
  assign o_release_head_only = release_head_only_r;
  assign o_lone_valid        = lone_valid_r;
  assign o_lone              = {NUM_PORTS{lone_r}};

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_refcount_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) s1_valid_r |-> !underflow)
  else $error("%m: frame-state refcount underflow at head %0d", s1_head_r);

  a_init_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    s1_valid_r && (s1_kind_r == OP_INIT) |-> s1_refcount_r != '0)
  else $error("%m: frame initialized with no reference");

  a_enqueue_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_enqueue_valid |-> o_enqueue_ready)
  else $error("%m: enqueue operation without a slot");

  a_flush_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_flush_valid && o_flush_ready |-> !i_grant_valid && !i_enqueue_valid && (o_finish_ready == '0))
  else $error("%m: flush operation taken over a higher request");

  a_flush_first_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_flush_first |-> !i_grant_valid && (o_finish_ready == '0))
  else $error("%m: grant or finish in the flush slot");

  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(o_finish_ready))
  else $error("%m: more than one finish accepted");
`endif

endmodule
