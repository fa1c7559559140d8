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

    // Release requests
    input  logic  i_release_room,
    output logic  o_release_valid,
    output page_t o_release_head,
    output logic  o_release_head_only
);

  localparam int MACRO_W = BANK_W;
  localparam int NUM_MACROS = NUM_BANKS;
  localparam int ROW_W = PAGE_W - MACRO_W;
  localparam int STATE_W = $bits(frame_state_t);

  typedef logic [MACRO_W-1:0] macro_t;
  typedef logic [ROW_W-1:0] row_t;

  typedef enum logic [2:0] {
    OP_GRANT,
    OP_FINISH,
    OP_WRITER_END,
    OP_INIT,
    OP_DROP,
    OP_RELEASE
  } op_e;

  // Operation chosen this cycle
  logic                                       op_valid;
  op_e                                        op_kind;
  page_t                                      op_head;
  port_t                                      op_port;
  logic                                       op_aborted;
  logic                                       op_reads;
  logic                                       op_writes;
  logic                                       finish_slot;
  logic         [ NUM_PORTS-1:0]              finish_pick;
  port_t                                      finish_port;
  logic                                       finish_any;
  port_t                                      finish_last_r;

  // Read stage
  logic                                       s1_valid_r;
  op_e                                        s1_kind_r;
  page_t                                      s1_head_r;
  port_t                                      s1_port_r;
  logic                                       s1_aborted_r;
  refcount_t                                  s1_refcount_r;
  logic                                       s1_writing_r;
  logic                                       s1_forward_r;
  macro_t                                     s1_macro_r;
  logic                                       s1_writes_r;

  // Modify stage
  frame_state_t                               current;
  frame_state_t                               updated;
  logic                                       release_now;
  logic                                       lone_now;
  frame_state_t                               written_r;
  logic                                       underflow;

  // Outputs
  logic                                       release_valid_r;
  page_t                                      release_head_r;
  logic                                       release_head_only_r;
  logic         [ NUM_PORTS-1:0]              lone_valid_r;
  logic                                       lone_r;

  // Memory
  logic         [NUM_MACROS-1:0]              read_enable;
  logic         [NUM_MACROS-1:0]              write_enable;
  logic         [NUM_MACROS-1:0][STATE_W-1:0] read_data;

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
    finish_any = found;
  end

  // Arbitrate: grant, writer end, enqueue, then walkers
  assign o_writer_ready = !i_grant_valid && i_release_room;
  assign o_enqueue_ready = !i_grant_valid && !i_writer_valid && i_release_room;
  assign finish_slot = o_enqueue_ready && !i_enqueue_pending;

  always_comb begin
    finish_pick = '0;
    if (finish_slot && finish_any) begin
      finish_pick[finish_port] = 1'b1;
    end
  end

  assign o_finish_ready = finish_pick;

  always_comb begin
    op_valid   = 1'b1;
    op_kind    = OP_GRANT;
    op_head    = i_grant_head;
    op_port    = i_grant_port;
    op_aborted = 1'b0;
    if (i_grant_valid) begin
      op_kind = OP_GRANT;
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
      op_kind    = OP_FINISH;
      op_head    = i_finish_head[finish_port];
      op_port    = finish_port;
      op_aborted = i_finish_aborted[finish_port];
    end else begin
      op_valid = 1'b0;
    end
  end

  assign op_reads  = op_valid && (op_kind != OP_INIT) && (op_kind != OP_RELEASE);
  assign op_writes = op_valid && (op_kind != OP_RELEASE);

  // Issue the read
  always_comb begin
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      read_enable[macro] = op_reads && (op_head[MACRO_W-1:0] == MACRO_W'(macro));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r    <= 1'b0;
      finish_last_r <= PORT_W'(NUM_PORTS - 1);
    end else begin
      s1_valid_r <= op_valid;
      if (finish_pick != '0) begin
        finish_last_r <= finish_port;
      end
    end
  end

  // Forward the write made this cycle to the next operation on the same entry
  always_ff @(posedge i_clk) begin
    s1_kind_r     <= op_kind;
    s1_head_r     <= op_head;
    s1_port_r     <= op_port;
    s1_aborted_r  <= op_aborted;
    s1_refcount_r <= i_enqueue_refcount;
    s1_writing_r  <= i_enqueue_writing;
    s1_macro_r    <= op_head[MACRO_W-1:0];
    s1_writes_r   <= op_writes;
    s1_forward_r  <= s1_valid_r && s1_writes_r && (s1_head_r == op_head);
  end

  // Modify
  assign current = s1_forward_r ? written_r : frame_state_t'(read_data[s1_macro_r]);

  always_comb begin
    updated     = current;
    release_now = 1'b0;
    lone_now    = (current.refcount - REFCOUNT_W'(current.writing)) == REFCOUNT_W'(1);
    underflow   = 1'b0;
    unique case (s1_kind_r)
      OP_GRANT: begin
        updated.lone = lone_now;
      end
      OP_FINISH, OP_DROP: begin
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

  // Write back
  always_comb begin
    for (int macro = 0; macro < NUM_MACROS; macro++) begin
      write_enable[macro] = s1_valid_r && s1_writes_r && (s1_macro_r == MACRO_W'(macro));
    end
  end

  for (genvar macro = 0; macro < NUM_MACROS; macro++) begin : g_macro
    ism_sram_1r1w #(
        .DEPTH(PAGES_PER_BANK),
        .WIDTH(STATE_W)
    ) u_state (
        .i_clk         (i_clk),
        .i_read_enable (read_enable[macro]),
        .i_read_addr   (op_head[PAGE_W-1:MACRO_W]),
        .o_read_data   (read_data[macro]),
        .i_write_enable(write_enable[macro]),
        .i_write_addr  (s1_head_r[PAGE_W-1:MACRO_W]),
        .i_write_data  (updated)
    );
  end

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
    written_r           <= updated;
    release_head_r      <= s1_head_r;
    release_head_only_r <= updated.lone && (s1_kind_r != OP_RELEASE);
    lone_r              <= lone_now;
  end

  assign o_release_valid     = release_valid_r;
  assign o_release_head      = release_head_r;
  assign o_release_head_only = release_head_only_r;
  assign o_lone_valid        = lone_valid_r;
  assign o_lone              = {NUM_PORTS{lone_r}};

  // Assertions
`ifndef SYNTHESIS
  // Start checking at the first reset, because state is random before it
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_on <= 1'b1;
    end
  end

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

  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(o_finish_ready))
  else $error("%m: more than one finish accepted");
`endif

endmodule
