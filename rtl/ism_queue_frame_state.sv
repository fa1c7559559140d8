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
    output logic  [NUM_PORTS-1:0] o_finish_ready,

    // Flush of one copy, or the release of an unshared frame
    input  logic  i_flush_valid,
    input  page_t i_flush_head,
    input  logic  i_flush_direct,
    output logic  o_flush_ready,
    input  logic  i_flush_first,
    input  logic  i_enqueue_hold,

    // Release requests
    input  logic  i_release_room,
    output logic  o_release_valid,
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

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef frame_state_t [LANES-1:0] word_t;

  typedef enum logic [2:0] {
    OP_GRANT,
    OP_FINISH,
    OP_WRITER_END,
    OP_INIT,
    OP_DROP,
    OP_RELEASE,
    OP_FLUSH
  } op_e;

  // Operation chosen this cycle
  logic                         op_valid;
  op_e                          op_kind;
  page_t                        op_head;
  port_t                        op_port;
  logic                         op_aborted;
  logic                         op_access;
  logic                         finish_slot;
  logic         [NUM_PORTS-1:0] finish_pick;
  port_t                        finish_port;
  logic                         finish_any;
  port_t                        finish_last_r;

  // Read stage
  logic                         s0_valid_r;
  op_e                          s0_kind_r;
  page_t                        s0_head_r;
  port_t                        s0_port_r;
  logic                         s0_aborted_r;
  refcount_t                    s0_refcount_r;
  logic                         s0_writing_r;
  logic                         s0_access_r;

  // Modify stage
  logic                         s1_valid_r;
  op_e                          s1_kind_r;
  page_t                        s1_head_r;
  port_t                        s1_port_r;
  logic                         s1_aborted_r;
  refcount_t                    s1_refcount_r;
  logic                         s1_writing_r;
  logic                         s1_access_r;
  logic                         s1_near_r;
  logic                         s1_far_r;
  word_t                        base_word;
  word_t                        modified_word;
  frame_state_t                 current;
  frame_state_t                 updated;
  logic                         release_now;
  logic                         lone_now;
  logic                         underflow;

  // Write stage, and the word written at the last edge
  logic                         s2_write_r;
  word_addr_t                   s2_addr_r;
  word_t                        s2_word_r;
  word_t                        s3_word_r;

  // Outputs
  logic                         release_valid_r;
  page_t                        release_head_r;
  logic                         release_head_only_r;
  logic         [NUM_PORTS-1:0] lone_valid_r;
  logic                         lone_r;

  // Memory
  logic         [   WORD_W-1:0] read_data;

  // Pick the finishing walker round robin
  always_comb begin
    logic [2*NUM_PORTS-1:0] doubled;
    logic [2*NUM_PORTS-1:0] masked;
    logic                   found;
    doubled     = {i_finish_valid, i_finish_valid};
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
  assign finish_any = (i_finish_valid != '0);

  // Arbitrate: grant, writer end, enqueue, then walkers. The flush slot comes first, and
  // the flush unit holds grants off it.
  assign o_writer_ready = !i_grant_valid && i_release_room && !i_flush_first;
  assign o_enqueue_ready = !i_grant_valid && !i_writer_valid && i_release_room && !i_enqueue_hold;
  assign finish_slot = !i_grant_valid && !i_writer_valid && i_release_room && !i_enqueue_pending &&
      !i_flush_first;

  always_comb begin
    finish_pick = '0;
    if (finish_slot && finish_any) begin
      finish_pick[finish_port] = 1'b1;
    end
  end

  assign o_finish_ready = finish_pick;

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
    end else begin
      s0_valid_r <= op_valid;
      s1_valid_r <= s0_valid_r;
      s2_write_r <= s1_valid_r && s1_access_r;
      if (finish_pick != '0) begin
        finish_last_r <= finish_port;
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

  // Register the results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
      lone_valid_r    <= '0;
    end else begin
      release_valid_r <= s1_valid_r && release_now;
      for (int port = 0; port < NUM_PORTS; port++) begin
        lone_valid_r[port] <= s1_valid_r && (s1_kind_r == OP_GRANT) && (s1_port_r == PORT_W'(port));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    release_head_r      <= s1_head_r;
    release_head_only_r <= updated.lone && (s1_kind_r != OP_RELEASE);
    lone_r              <= lone_now && !s1_aborted_r;
  end

  assign o_release_valid     = release_valid_r;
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
