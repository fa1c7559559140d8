// Frame state: writer's port, readers' port and grant port

module ism_queue_frame_state
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Grant port: a shared copy's grant, always taken
    input  logic                  i_grant_valid,
    input  page_t                 i_grant_head,
    input  port_t                 i_grant_port,
    input  logic                  i_grant_cut,
    output logic  [NUM_PORTS-1:0] o_lone_valid,
    output logic  [NUM_PORTS-1:0] o_lone,

    // Writer port: the init of a shared frame at its first copy, taken as it fires
    input  logic        i_init_valid,
    input  page_t       i_init_head,
    input  refcount_t   i_init_copies,
    input  logic        i_init_writing,
    input  cell_count_t i_init_cells,
    output logic        o_init_ready,

    // Writer port: a writer end
    input  logic        i_writer_valid,
    input  page_t       i_writer_head,
    input  cell_count_t i_writer_cells,
    input  stamp_t      i_writer_stamp,
    output logic        o_writer_ready,

    // Readers' port: walker finishes
    input  logic   [NUM_PORTS-1:0] i_finish_valid,
    input  page_t  [NUM_PORTS-1:0] i_finish_head,
    input  logic   [NUM_PORTS-1:0] i_finish_lone,
    input  logic   [NUM_PORTS-1:0] i_finish_cut,
    input  stamp_t [NUM_PORTS-1:0] i_finish_stamp,
    output logic   [NUM_PORTS-1:0] o_finish_ready,

    // Readers' port: a flushed copy, or the release of an unshared frame by the flush
    input  logic        i_flush_valid,
    input  logic        i_flush_first,
    input  page_t       i_flush_head,
    input  logic        i_flush_direct,
    input  cell_count_t i_flush_cells,
    input  stamp_t      i_flush_stamp,
    output logic        o_flush_ready,

    // Readers' port: a copy dropped at the enqueue, or the release of an unshared frame
    input  logic        i_drop_valid,
    input  page_t       i_drop_head,
    input  logic        i_drop_direct,
    input  cell_count_t i_drop_cells,
    input  stamp_t      i_drop_stamp,
    output logic        o_drop_ready,

    // Releases with their frames' cells, the readers' port's first
    output logic        [1:0] o_release_valid,
    output page_t       [1:0] o_release_head,
    output logic        [1:0] o_release_head_only,
    output cell_count_t [1:0] o_release_cells,
    output stamp_t      [1:0] o_release_stamp
);

  localparam int LANES = 8;
  localparam int LANE_W = $clog2(LANES);
  localparam int WORD_ADDR_W = PAGE_W - LANE_W;
  localparam int WRITER_W = $bits(frame_writer_t);
  localparam int READERS_W = $bits(frame_readers_t);
  localparam int REQUESTERS = NUM_PORTS + 2;
  localparam int FLUSH_INDEX = NUM_PORTS;
  localparam int DROP_INDEX = NUM_PORTS + 1;
  localparam int REQUEST_W = $clog2(REQUESTERS);

  // Copies of each part, by the port that reads them
  localparam int COPY_OWNER = 0;
  localparam int COPY_OTHER = 1;
  localparam int COPY_GRANT = 2;

  typedef frame_writer_t [LANES-1:0] writer_word_t;
  typedef frame_readers_t [LANES-1:0] readers_word_t;
  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  typedef enum logic [1:0] {
    READ_FINISH,
    READ_FLUSH,
    READ_DROP,
    READ_DIRECT
  } read_kind_e;

  // Macro accesses, in the order W-writer, W-readers, W-grant, R-readers, R-writer, R-grant.
  // The testbench counts them, and nothing else reads them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [           5:0] access_read;
  logic           [           5:0] access_write;
  /* verilator lint_on UNUSEDSIGNAL */

  // Part memories
  logic           [           2:0] writer_part_read;
  word_addr_t     [           2:0] writer_part_addr;
  writer_word_t   [           2:0] writer_part_word;
  logic           [           2:0] readers_part_read;
  word_addr_t     [           2:0] readers_part_addr;
  readers_word_t  [           2:0] readers_part_word;

  // Readers' port selection
  logic           [REQUESTERS-1:0] request;
  logic           [REQUESTERS-1:0] pick;
  logic           [REQUESTERS-1:0] take;
  page_t          [REQUESTERS-1:0] request_head;
  logic           [REQUESTERS-1:0] lead_ok;
  logic           [REQUESTERS-1:0] follow_ok;
  refcount_t                       read_count;
  logic           [ REQUEST_W-1:0] last_r;
  logic           [ REQUEST_W-1:0] pick_index;
  logic                            read_take;
  read_kind_e                      read_kind;
  page_t                           read_head;
  logic                            read_lone;
  cell_count_t                     read_cells;
  stamp_t                          read_stamp;

  // Readers' port stages
  logic                            rd_read_valid_r;
  read_kind_e                      rd_read_kind_r;
  page_t                           rd_read_head_r;
  logic                            rd_read_lone_r;
  refcount_t                       rd_read_count_r;
  cell_count_t                     rd_read_cells_r;
  stamp_t                          rd_read_stamp_r;
  logic                            rd_decide_valid_r;
  read_kind_e                      rd_decide_kind_r;
  page_t                           rd_decide_head_r;
  logic                            rd_decide_lone_r;
  refcount_t                       rd_decide_count_r;
  cell_count_t                     rd_decide_cells_r;
  stamp_t                          rd_decide_stamp_r;
  logic                            rd_access;
  frame_writer_t                   rd_writer;
  refcount_t                       rd_base;
  refcount_t                       rd_ended;
  logic                            rd_lone;
  logic                            rd_release;
  logic                            rd_head_only;
  cell_count_t                     rd_cells;
  logic                            rd_write;
  readers_word_t                   rd_word;

  // Writer port selection
  logic                            writer_last_r;
  logic                            writer_take;
  logic                            wr_take;

  // Writer port stages
  logic                            wr_read_valid_r;
  logic                            wr_read_init_r;
  page_t                           wr_read_head_r;
  refcount_t                       wr_read_copies_r;
  logic                            wr_read_writing_r;
  cell_count_t                     wr_read_cells_r;
  stamp_t                          wr_read_stamp_r;
  logic                            wr_decide_valid_r;
  logic                            wr_decide_init_r;
  page_t                           wr_decide_head_r;
  refcount_t                       wr_decide_copies_r;
  logic                            wr_decide_writing_r;
  cell_count_t                     wr_decide_cells_r;
  stamp_t                          wr_decide_stamp_r;
  // The writer port carries its own pages
  /* verilator lint_off UNUSEDSIGNAL */
  frame_writer_t                   wr_writer;
  /* verilator lint_on UNUSEDSIGNAL */
  frame_readers_t                  wr_readers;
  logic                            wr_bypass;
  refcount_t                       wr_ended;
  logic                            wr_lone;
  frame_writer_t                   wr_updated;
  logic                            wr_release;
  writer_word_t                    wr_word;

  // Grant port stages
  logic                            gr_read_valid_r;
  page_t                           gr_read_head_r;
  port_t                           gr_read_port_r;
  logic                            gr_read_cut_r;
  logic                            gr_decide_valid_r;
  logic           [    LANE_W-1:0] gr_decide_lane_r;
  port_t                           gr_decide_port_r;
  logic                            gr_decide_cut_r;
  refcount_t                       gr_target;
  refcount_t                       gr_ended;
  logic                            gr_lone;

  // Outputs
  logic           [           1:0] release_valid_r;
  page_t          [           1:0] release_head_r;
  logic           [           1:0] release_head_only_r;
  cell_count_t    [           1:0] release_cells_r;
  stamp_t         [           1:0] release_stamp_r;
  logic           [ NUM_PORTS-1:0] lone_valid_r;
  logic                            lone_r;

  // Readers' port: round robin over the walkers, the flush and the enqueue
  assign request = {i_drop_valid, i_flush_valid, i_finish_valid};

  always_comb begin
    logic [2*REQUESTERS-1:0] doubled;
    logic                    found;
    doubled    = {request, request};
    pick_index = '0;
    found      = 1'b0;
    for (int index = 0; index < 2 * REQUESTERS; index++) begin
      if (doubled[index] && (index > int'(last_r)) && !found) begin
        found      = 1'b1;
        pick_index = REQUEST_W'(index % REQUESTERS);
      end
    end
  end

  // The flush's own slot goes to the flush, and to the round robin when the flush has no removal
  always_comb begin
    pick = '0;
    if (i_flush_first && i_flush_valid) begin
      pick[FLUSH_INDEX] = 1'b1;
    end else if (read_take) begin
      pick[pick_index] = 1'b1;
    end
  end

  assign read_take = (request != '0);

  // Take with the chosen request every other waiting end of a copy of the same frame, so that a
  // burst of finishes of one frame is one operation. A finish that cuts its copy goes alone,
  // because the cut queue takes one walker's cut a cycle, and the flush never joins another
  // request, to keep its removal off the head compare.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      request_head[port] = i_finish_head[port];
      lead_ok[port]      = !i_finish_cut[port];
      follow_ok[port]    = !i_finish_cut[port];
    end
    request_head[FLUSH_INDEX] = i_flush_head;
    lead_ok[FLUSH_INDEX]      = !i_flush_direct;
    follow_ok[FLUSH_INDEX]    = 1'b0;
    request_head[DROP_INDEX]  = i_drop_head;
    lead_ok[DROP_INDEX]       = !i_drop_direct;
    follow_ok[DROP_INDEX]     = !i_drop_direct;
  end

  always_comb begin
    take = pick;
    for (int lead = 0; lead < REQUESTERS; lead++) begin
      for (int other = 0; other < REQUESTERS; other++) begin
        if (pick[lead] && lead_ok[lead] && (other != lead) && request[other] && follow_ok[other] &&
            (request_head[other] == request_head[lead])) begin
          take[other] = 1'b1;
        end
      end
    end
  end

  assign o_finish_ready = take[NUM_PORTS-1:0];
  assign o_flush_ready  = pick[FLUSH_INDEX];
  assign o_drop_ready   = take[DROP_INDEX];

  always_comb begin
    read_kind  = READ_FINISH;
    read_head  = '0;
    read_lone  = 1'b0;
    read_stamp = '0;
    read_cells = '0;
    read_count = '0;
    for (int index = 0; index < REQUESTERS; index++) begin
      read_count = read_count + REFCOUNT_W'(take[index]);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (take[port]) begin
        read_lone = read_lone || i_finish_lone[port];
      end
      if (pick[port]) begin
        read_head  = i_finish_head[port];
        read_stamp = i_finish_stamp[port];
      end
    end
    if (pick[FLUSH_INDEX]) begin
      read_kind  = i_flush_direct ? READ_DIRECT : READ_FLUSH;
      read_head  = i_flush_head;
      read_cells = i_flush_cells;
      read_stamp = i_flush_stamp;
    end
    if (pick[DROP_INDEX]) begin
      read_kind  = i_drop_direct ? READ_DIRECT : READ_DROP;
      read_head  = i_drop_head;
      read_cells = i_drop_cells;
      read_stamp = i_drop_stamp;
    end
  end

  // Writer port: the init and the writer end take turns when both wait
  assign o_init_ready   = !i_writer_valid || writer_last_r;
  assign writer_take    = i_writer_valid && !i_init_valid;
  assign o_writer_ready = writer_take;
  assign wr_take        = i_init_valid || writer_take;

  // Register each port's selection, which then drives its reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r            <= REQUEST_W'(REQUESTERS - 1);
      writer_last_r     <= 1'b0;
      rd_read_valid_r   <= 1'b0;
      rd_decide_valid_r <= 1'b0;
      wr_read_valid_r   <= 1'b0;
      wr_decide_valid_r <= 1'b0;
      gr_read_valid_r   <= 1'b0;
      gr_decide_valid_r <= 1'b0;
    end else begin
      if (read_take && !(i_flush_first && i_flush_valid)) begin
        last_r <= pick_index;
      end
      if (wr_take) begin
        writer_last_r <= writer_take;
      end
      rd_read_valid_r   <= read_take;
      rd_decide_valid_r <= rd_read_valid_r;
      wr_read_valid_r   <= wr_take;
      wr_decide_valid_r <= wr_read_valid_r;
      gr_read_valid_r   <= i_grant_valid;
      gr_decide_valid_r <= gr_read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_read_kind_r      <= read_kind;
    rd_read_head_r      <= read_head;
    rd_read_lone_r      <= read_lone;
    rd_read_count_r     <= read_count;
    rd_read_cells_r     <= read_cells;
    rd_read_stamp_r     <= read_stamp;
    rd_decide_kind_r    <= rd_read_kind_r;
    rd_decide_head_r    <= rd_read_head_r;
    rd_decide_lone_r    <= rd_read_lone_r;
    rd_decide_count_r   <= rd_read_count_r;
    rd_decide_cells_r   <= rd_read_cells_r;
    rd_decide_stamp_r   <= rd_read_stamp_r;
    wr_read_init_r      <= i_init_valid;
    wr_read_head_r      <= i_init_valid ? i_init_head : i_writer_head;
    wr_read_copies_r    <= i_init_copies;
    wr_read_writing_r   <= i_init_writing;
    wr_read_cells_r     <= i_init_valid ? i_init_cells : i_writer_cells;
    wr_read_stamp_r     <= i_writer_stamp;
    wr_decide_init_r    <= wr_read_init_r;
    wr_decide_head_r    <= wr_read_head_r;
    wr_decide_copies_r  <= wr_read_copies_r;
    wr_decide_writing_r <= wr_read_writing_r;
    wr_decide_cells_r   <= wr_read_cells_r;
    wr_decide_stamp_r   <= wr_read_stamp_r;
    gr_read_head_r      <= i_grant_head;
    gr_read_port_r      <= i_grant_port;
    gr_read_cut_r       <= i_grant_cut;
    gr_decide_lane_r    <= gr_read_head_r[LANE_W-1:0];
    gr_decide_port_r    <= gr_read_port_r;
    gr_decide_cut_r     <= gr_read_cut_r;
  end

  // Read each port's own copies of both parts
  assign writer_part_read[COPY_OWNER]  = wr_read_valid_r;
  assign writer_part_addr[COPY_OWNER]  = wr_read_head_r[PAGE_W-1:LANE_W];
  assign writer_part_read[COPY_OTHER]  = rd_read_valid_r && (rd_read_kind_r != READ_DIRECT);
  assign writer_part_addr[COPY_OTHER]  = rd_read_head_r[PAGE_W-1:LANE_W];
  assign writer_part_read[COPY_GRANT]  = gr_read_valid_r;
  assign writer_part_addr[COPY_GRANT]  = gr_read_head_r[PAGE_W-1:LANE_W];
  assign readers_part_read[COPY_OWNER] = writer_part_read[COPY_OTHER];
  assign readers_part_addr[COPY_OWNER] = rd_read_head_r[PAGE_W-1:LANE_W];
  assign readers_part_read[COPY_OTHER] = wr_read_valid_r;
  assign readers_part_addr[COPY_OTHER] = wr_read_head_r[PAGE_W-1:LANE_W];
  assign readers_part_read[COPY_GRANT] = gr_read_valid_r;
  assign readers_part_addr[COPY_GRANT] = gr_read_head_r[PAGE_W-1:LANE_W];

  ism_queue_state_part #(
      .ENTRY_W(WRITER_W),
      .LANES  (LANES),
      .COPIES (3)
  ) u_writer_part (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_read_valid(writer_part_read),
      .i_read_addr (writer_part_addr),
      .o_word      (writer_part_word),

      .i_decide_valid(wr_decide_valid_r),
      .i_decide_addr (wr_decide_head_r[PAGE_W-1:LANE_W]),
      .i_decide_word (wr_word),
      .o_access_read (access_read[2:0]),
      .o_access_write(access_write[2:0])
  );

  ism_queue_state_part #(
      .ENTRY_W(READERS_W),
      .LANES  (LANES),
      .COPIES (3),
      .TRACK  (1'b1)
  ) u_readers_part (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_read_valid(readers_part_read),
      .i_read_addr (readers_part_addr),
      .o_word      (readers_part_word),

      .i_decide_valid(rd_write),
      .i_decide_addr (rd_decide_head_r[PAGE_W-1:LANE_W]),
      .i_decide_word (rd_word),
      .o_access_read (access_read[5:3]),
      .o_access_write(access_write[5:3])
  );

  // Readers' decision: one more copy ended
  assign rd_access = (rd_decide_kind_r != READ_DIRECT);
  assign rd_writer = writer_part_word[COPY_OTHER][rd_decide_head_r[LANE_W-1:0]];
  assign rd_base   = readers_part_word[COPY_OWNER][rd_decide_head_r[LANE_W-1:0]].ended;
  assign rd_ended  = rd_base + rd_decide_count_r;
  assign rd_lone   = rd_decide_lone_r;
  assign rd_write  = rd_decide_valid_r && rd_access;

  always_comb begin
    rd_release   = 1'b1;
    rd_head_only = 1'b0;
    if (rd_access) begin
      rd_release   = !rd_writer.writing && (rd_writer.target == rd_ended);
      rd_head_only = rd_lone;
    end
  end

  // Take a shared frame's cells from the writer's part and an unshared one's from its operation
  assign rd_cells = rd_access ? rd_writer.cells : rd_decide_cells_r;

  always_comb begin
    rd_word                               = readers_part_word[COPY_OWNER];
    rd_word[rd_decide_head_r[LANE_W-1:0]] = '{ended: rd_ended, lone: rd_lone};
  end

  // Writer's decision, which sees the readers' decision of the same cycle
  assign wr_writer  = writer_part_word[COPY_OWNER][wr_decide_head_r[LANE_W-1:0]];
  assign wr_readers = readers_part_word[COPY_OTHER][wr_decide_head_r[LANE_W-1:0]];
  assign wr_bypass  = rd_write && (rd_decide_head_r == wr_decide_head_r);
  assign wr_ended   = wr_bypass ? rd_ended : wr_readers.ended;
  assign wr_lone    = wr_bypass ? rd_lone : wr_readers.lone;

  always_comb begin
    if (wr_decide_init_r) begin
      wr_updated = '{
          target: wr_ended + wr_decide_copies_r,
          writing: wr_decide_writing_r,
          cells: wr_decide_cells_r
      };
      wr_release = 1'b0;
    end else begin
      wr_updated = '{target: wr_writer.target, writing: 1'b0, cells: wr_decide_cells_r};
      wr_release = (wr_writer.target == wr_ended);
    end
  end


  always_comb begin
    wr_word                               = writer_part_word[COPY_OWNER];
    wr_word[wr_decide_head_r[LANE_W-1:0]] = wr_updated;
  end

  // Grant's answer from both parts, a cycle behind the other ports' decisions
  assign gr_target = writer_part_word[COPY_GRANT][gr_decide_lane_r].target;
  assign gr_ended  = readers_part_word[COPY_GRANT][gr_decide_lane_r].ended;
  assign gr_lone   = ((gr_target - gr_ended) == REFCOUNT_W'(1)) && !gr_decide_cut_r;

  // Register the releases and the lone answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= '0;
      lone_valid_r    <= '0;
    end else begin
      release_valid_r[0] <= rd_decide_valid_r && rd_release;
      release_valid_r[1] <= wr_decide_valid_r && !wr_decide_init_r && wr_release;
      for (int port = 0; port < NUM_PORTS; port++) begin
        lone_valid_r[port] <= gr_decide_valid_r && (gr_decide_port_r == PORT_W'(port));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    release_head_r[0]      <= rd_decide_head_r;
    release_head_only_r[0] <= rd_head_only;
    release_cells_r[0]     <= rd_cells;
    release_stamp_r[0]     <= rd_decide_stamp_r;
    release_head_r[1]      <= wr_decide_head_r;
    release_head_only_r[1] <= wr_lone;
    release_cells_r[1]     <= wr_decide_cells_r;
    release_stamp_r[1]     <= wr_decide_stamp_r;
    lone_r                 <= gr_lone;
  end

  assign o_release_valid     = release_valid_r;
  assign o_release_head      = release_head_r;
  assign o_release_head_only = release_head_only_r;
  assign o_release_cells     = release_cells_r;
  assign o_release_stamp     = release_stamp_r;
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

  a_readers_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    rd_write |-> REFCOUNT_W'(rd_writer.target - rd_base) >= rd_decide_count_r)
  else $error("%m: copy ended with no copy left at head %0d", rd_decide_head_r);

  a_writer_end_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    wr_decide_valid_r && !wr_decide_init_r |-> wr_writer.writing)
  else $error("%m: writer end of a frame not being written at head %0d", wr_decide_head_r);

  a_init_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    wr_decide_valid_r && wr_decide_init_r |-> wr_decide_copies_r != '0)
  else $error("%m: frame initialized with no copy at head %0d", wr_decide_head_r);

  a_init_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_init_valid |-> o_init_ready)
  else $error("%m: init taken out of its turn");

  a_one_read_operation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(pick))
  else $error("%m: more than one readers' operation in a cycle");

  a_one_frame_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    read_take |-> (take == pick) || (read_kind != READ_DIRECT))
  else $error("%m: requests joined to the release of an unshared frame");

  a_one_writer_operation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !(i_init_valid && writer_take))
  else $error("%m: init and writer end in one cycle");

  a_flush_slot_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_flush_first && i_flush_valid |-> o_flush_ready)
  else $error("%m: flush slot given away");

  // Frames whose init was selected and that are not released yet
  logic [NUM_PAGES-1:0] live_r;

  // The simulation-only map of live frames is wider than the replication limit
  /* verilator lint_off WIDTHCONCAT */
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      if (rd_decide_valid_r && rd_release && rd_access) begin
        live_r[rd_decide_head_r] <= 1'b0;
      end
      if (wr_decide_valid_r && !wr_decide_init_r && wr_release) begin
        live_r[wr_decide_head_r] <= 1'b0;
      end
      if (i_init_valid) begin
        live_r[i_init_head] <= 1'b1;
      end
    end
  end
  /* verilator lint_on WIDTHCONCAT */

  a_readers_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    read_take && (read_kind != READ_DIRECT) |-> live_r[read_head])
  else $error("%m: readers' operation at head %0d selected before its frame's init", read_head);

  a_one_release_a_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    release_valid_r == 2'b11 |-> release_head_r[0] != release_head_r[1])
  else $error("%m: frame %0d released by both ports", release_head_r[0]);

`endif

endmodule
