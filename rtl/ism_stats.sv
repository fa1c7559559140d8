// Statistics counters

module ism_stats
  import ism_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Admission request, decided one cycle later
    input logic      i_request_discard,
    input port_map_t i_request_port_map,
    input class_t    i_request_class,
    input logic      i_request_last,

    // Admission decision
    input logic                         i_decision_valid,
    input port_map_t                    i_cell_copies,
    input port_map_t                    i_cell_refused,
    input drop_reason_e [NUM_PORTS-1:0] i_cell_refused_reason,

    // Other drops
    input logic   i_copy_pool_drop_valid,
    input queue_t i_copy_pool_drop_queue,
    input logic   i_flush_valid,
    input queue_t i_flush_queue,

    // Queue depths
    input setting_t [NUM_QUEUES-1:0] i_queue_depth,

    // Bank residency
    input logic [NUM_BANKS-1:0][1:0] i_bank_state,
    input logic [NUM_BANKS-1:0]      i_bank_light_sleep,
    input logic [NUM_BANKS-1:0]      i_link_light_sleep,

    // Register file counter port
    input  logic                  i_counter_valid,
    input  logic [APB_ADDR_W-1:0] i_counter_addr,
    input  logic                  i_counter_clear,
    output logic                  o_counter_ready,
    output logic [          47:0] o_counter_data
);

  localparam int COUNTER_W = 48;

  // Queue counter words, in map order; the drop reasons follow DROP_THRESHOLD
  localparam int WORD_ADMIT_FRAMES = 0;
  localparam int WORD_ADMIT_CELLS = 1;
  localparam int WORD_DROP_CELLS = 2;
  localparam int WORD_REASON_BASE = 3;
  localparam int WORD_COPY_POOL = WORD_REASON_BASE + int'(DROP_COPY_POOL);
  localparam int WORD_FLUSHED = WORD_REASON_BASE + int'(DROP_FLUSH);
  localparam int WORD_PEAK_DEPTH = 9;
  localparam int QUEUE_WORD_W = 4;

  // Words counted at most once a cycle come first, then the two that can count twice
  localparam int SINGLE_KINDS = WORD_COPY_POOL;
  localparam int DOUBLE_KINDS = 2;
  localparam int QUEUE_KINDS = SINGLE_KINDS + DOUBLE_KINDS;

  // Bank counter words, in map order
  localparam int BANK_WORD_ACTIVE = 0;
  localparam int BANK_WORD_LIGHT_SLEEP = 1;
  localparam int BANK_WORD_OFF = 2;
  localparam int BANK_WORD_WAKING = 3;
  localparam int BANK_WORDS = 4;
  localparam int BANK_WORD_W = 2;
  localparam int BANK_ENTRIES = NUM_BANKS * BANK_WORDS;
  localparam int BANK_ENTRY_W = $clog2(BANK_ENTRIES);

  // Bank power states
  localparam logic [1:0] BANK_OFF = 2'd0;
  localparam logic [1:0] BANK_WAKING = 2'd1;

  // Drain bound. A software operation takes the drain slot of one cycle, and the next one can
  // start 4 cycles later at the earliest, because each is held busy until the register file
  // takes its data 3 cycles after it starts. So the drain pointer moves in at least 3 of every
  // 4 cycles, and passes the same entry again within N + ceil(N / 3) cycles: 128 for the 96
  // queues of the large build (64 small) and 86 for its 64 bank entries (43 small). A delta
  // holds the events of those cycles, at most one a cycle, or two for the copy-pool and flush
  // words (a refusal with that reason and the separate drop input). The deltas are thus 8 bits
  // (large) or 7 bits (small) per queue word, 9 or 8 bits for the two double words, and 7 or 6
  // bits per bank word. An event reaches its delta two edges after it is presented and its
  // memory within 3 more cycles of the drain, so it is counted within 133 cycles, well inside
  // the 512 cycles that the register map allows. The link-bank words follow the same rule with
  // one entry a bank.
  localparam int SOFTWARE_SPACING = 4;
  localparam int QUEUE_DRAIN_GAP =
      NUM_QUEUES + (NUM_QUEUES + SOFTWARE_SPACING - 2) / (SOFTWARE_SPACING - 1);
  localparam int BANK_DRAIN_GAP =
      BANK_ENTRIES + (BANK_ENTRIES + SOFTWARE_SPACING - 2) / (SOFTWARE_SPACING - 1);
  localparam int LINK_DRAIN_GAP =
      NUM_BANKS + (NUM_BANKS + SOFTWARE_SPACING - 2) / (SOFTWARE_SPACING - 1);
  localparam int SINGLE_DELTA_W = $clog2(QUEUE_DRAIN_GAP + 1);
  localparam int DOUBLE_DELTA_W = $clog2(2 * QUEUE_DRAIN_GAP + 1);
  localparam int BANK_DELTA_W = $clog2(BANK_DRAIN_GAP + 1);
  localparam int LINK_DELTA_W = $clog2(LINK_DRAIN_GAP + 1);

  typedef enum logic [1:0] {
    SOURCE_QUEUE,
    SOURCE_PEAK,
    SOURCE_BANK,
    SOURCE_LINK
  } source_e;

  // Keep the requested cell until its decision
  logic      requested_discard_r;
  port_map_t requested_port_map_r;
  class_t    requested_class_r;
  logic      requested_last_r;
  logic      cell_valid;

  always_ff @(posedge i_clk) begin
    requested_discard_r  <= i_request_discard;
    requested_port_map_r <= i_request_port_map;
    requested_class_r    <= i_request_class;
    requested_last_r     <= i_request_last;
  end

  // Count a discarded frame's bad cell neither as admitted nor as dropped
  assign cell_valid = i_decision_valid && !requested_discard_r;

  // Register the events at the unit boundary
  logic                              cell_valid_r;
  port_map_t                         cell_port_map_r;
  class_t                            cell_class_r;
  logic                              cell_last_r;
  port_map_t                         cell_copies_r;
  port_map_t                         cell_refused_r;
  drop_reason_e [NUM_PORTS-1:0]      cell_reason_r;
  logic                              copy_pool_valid_r;
  queue_t                            copy_pool_queue_r;
  logic                              flush_valid_r;
  queue_t                            flush_queue_r;
  logic         [NUM_BANKS-1:0][1:0] bank_state_r;
  logic         [NUM_BANKS-1:0]      bank_light_r;
  logic         [NUM_BANKS-1:0]      link_light_r;
  logic                              bank_sampled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_valid_r      <= 1'b0;
      copy_pool_valid_r <= 1'b0;
      flush_valid_r     <= 1'b0;
      bank_state_r      <= '0;
      bank_light_r      <= '0;
      link_light_r      <= '0;
      bank_sampled_r    <= 1'b0;
    end else begin
      cell_valid_r      <= cell_valid;
      copy_pool_valid_r <= i_copy_pool_drop_valid;
      flush_valid_r     <= i_flush_valid;
      bank_state_r      <= i_bank_state;
      bank_light_r      <= i_bank_light_sleep;
      link_light_r      <= i_link_light_sleep;
      bank_sampled_r    <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cell_valid) begin
      cell_port_map_r <= requested_port_map_r;
      cell_class_r    <= requested_class_r;
      cell_last_r     <= requested_last_r;
      cell_copies_r   <= i_cell_copies;
      cell_refused_r  <= i_cell_refused;
      cell_reason_r   <= i_cell_refused_reason;
    end
    if (i_copy_pool_drop_valid) begin
      copy_pool_queue_r <= i_copy_pool_drop_queue;
    end
    if (i_flush_valid) begin
      flush_queue_r <= i_flush_queue;
    end
  end

  // Decode the events of each queue
  logic [NUM_QUEUES-1:0][SINGLE_KINDS-1:0]      single_events;
  logic [NUM_QUEUES-1:0][DOUBLE_KINDS-1:0][1:0] double_events;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
        automatic int   queue = port * NUM_CLASSES + class_id;
        automatic logic hit = cell_valid_r && (cell_class_r == CLASS_W'(class_id));
        automatic logic taken = hit && cell_copies_r[port];
        automatic logic refused = hit && cell_refused_r[port];
        automatic logic pool_drop = copy_pool_valid_r && (copy_pool_queue_r == QUEUE_W'(queue));
        automatic logic flushed = flush_valid_r && (flush_queue_r == QUEUE_W'(queue));
        single_events[queue][WORD_ADMIT_FRAMES] = taken && cell_last_r;
        single_events[queue][WORD_ADMIT_CELLS] = taken;
        single_events[queue][WORD_DROP_CELLS] = hit && cell_port_map_r[port] && !cell_copies_r[port];
        for (int reason = 0; reason < SINGLE_KINDS - WORD_REASON_BASE; reason++) begin
          single_events[queue][WORD_REASON_BASE+reason] =
              refused && (cell_reason_r[port] == drop_reason_e'(reason));
        end
        double_events[queue][WORD_COPY_POOL-SINGLE_KINDS] =
            2'(refused && (cell_reason_r[port] == DROP_COPY_POOL)) + 2'(pool_drop);
        double_events[queue][WORD_FLUSHED-SINGLE_KINDS] =
            2'(refused && (cell_reason_r[port] == DROP_FLUSH)) + 2'(flushed);
      end
    end
  end

  // Decode the residency word of each bank, from the first state sampled after a reset
  logic [BANK_ENTRIES-1:0] bank_events;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      automatic int word;
      if (bank_state_r[bank] == BANK_OFF) begin
        word = BANK_WORD_OFF;
      end else if (bank_state_r[bank] == BANK_WAKING) begin
        word = BANK_WORD_WAKING;
      end else if (bank_light_r[bank]) begin
        word = BANK_WORD_LIGHT_SLEEP;
      end else begin
        word = BANK_WORD_ACTIVE;
      end
      for (int state = 0; state < BANK_WORDS; state++) begin
        bank_events[bank*BANK_WORDS+state] = bank_sampled_r && (word == state);
      end
    end
  end

  // Count link-bank light sleep from the first sample after a reset
  logic [NUM_BANKS-1:0] link_events;

  assign link_events = bank_sampled_r ? link_light_r : '0;

  // Decode the software operation
  logic                      software_busy_r;
  logic                      software_start;
  logic                      software_queue;
  logic                      software_link;
  queue_t                    software_queue_id;
  logic   [QUEUE_WORD_W-1:0] software_word;
  logic   [BANK_ENTRY_W-1:0] software_bank_entry;
  bank_t                     software_link_bank;

  assign software_start = i_counter_valid && !software_busy_r;
  assign software_queue = i_counter_addr[15:14] == ism_csr_pkg::BLOCK_QUEUE_COUNTERS;
  assign software_link = i_counter_addr[15:9] == ism_csr_pkg::BLOCK_LINK_COUNTERS;
  assign software_link_bank = BANK_W'(i_counter_addr[6:3]);
  assign software_queue_id = QUEUE_W'(i_counter_addr[13:7]);
  assign software_word = i_counter_addr[6:3];
  assign software_bank_entry = {BANK_W'(i_counter_addr[8:5]), BANK_WORD_W'(i_counter_addr[4:3])};

  // Move the drain pointers in every cycle without a software operation
  logic                      drain;
  queue_t                    queue_pointer_r;
  logic                      queue_first_pass_r;
  logic   [BANK_ENTRY_W-1:0] bank_pointer_r;
  logic                      bank_first_pass_r;
  bank_t                     link_pointer_r;
  logic                      link_first_pass_r;

  assign drain = !software_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_pointer_r    <= '0;
      queue_first_pass_r <= 1'b1;
      bank_pointer_r     <= '0;
      bank_first_pass_r  <= 1'b1;
      link_pointer_r     <= '0;
      link_first_pass_r  <= 1'b1;
    end else if (drain) begin
      if (queue_pointer_r == QUEUE_W'(NUM_QUEUES - 1)) begin
        queue_pointer_r    <= '0;
        queue_first_pass_r <= 1'b0;
      end else begin
        queue_pointer_r <= queue_pointer_r + 1'b1;
      end
      if (bank_pointer_r == BANK_ENTRY_W'(BANK_ENTRIES - 1)) begin
        bank_pointer_r    <= '0;
        bank_first_pass_r <= 1'b0;
      end else begin
        bank_pointer_r <= bank_pointer_r + 1'b1;
      end
      if (link_pointer_r == BANK_W'(NUM_BANKS - 1)) begin
        link_pointer_r    <= '0;
        link_first_pass_r <= 1'b0;
      end else begin
        link_pointer_r <= link_pointer_r + 1'b1;
      end
    end
  end

  // Queue deltas
  logic [SINGLE_KINDS-1:0][SINGLE_DELTA_W-1:0] single_delta;
  logic [DOUBLE_KINDS-1:0][DOUBLE_DELTA_W-1:0] double_delta;
  logic [ QUEUE_KINDS-1:0][DOUBLE_DELTA_W-1:0] queue_delta;

  ism_stats_deltas #(
      .ENTRIES(NUM_QUEUES),
      .KINDS  (SINGLE_KINDS),
      .EVENT_W(1),
      .DELTA_W(SINGLE_DELTA_W)
  ) u_single_deltas (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_events     (single_events),
      .i_drain      (drain),
      .i_drain_entry(queue_pointer_r),
      .o_delta      (single_delta)
  );

  ism_stats_deltas #(
      .ENTRIES(NUM_QUEUES),
      .KINDS  (DOUBLE_KINDS),
      .EVENT_W(2),
      .DELTA_W(DOUBLE_DELTA_W)
  ) u_double_deltas (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_events     (double_events),
      .i_drain      (drain),
      .i_drain_entry(queue_pointer_r),
      .o_delta      (double_delta)
  );

  always_comb begin
    for (int kind = 0; kind < SINGLE_KINDS; kind++) begin
      queue_delta[kind] = DOUBLE_DELTA_W'(single_delta[kind]);
    end
    for (int kind = 0; kind < DOUBLE_KINDS; kind++) begin
      queue_delta[SINGLE_KINDS+kind] = double_delta[kind];
    end
  end

  // Queue counter memories, one word a queue. Until the first pass of the pointer has reached
  // a word, the word is taken as zero, which clears the counters after a reset with no pass
  // of its own.
  logic                                  queue_fresh;
  logic [QUEUE_KINDS-1:0][COUNTER_W-1:0] queue_value;

  assign queue_fresh = queue_first_pass_r && (drain || (software_queue_id >= queue_pointer_r));

  for (genvar kind = 0; kind < QUEUE_KINDS; kind++) begin : g_queue_memory
    logic op_valid;

    assign op_valid = drain ? (queue_first_pass_r || (queue_delta[kind] != '0))
        : (software_queue && (software_word == QUEUE_WORD_W'(kind)));

    ism_stats_counter_ram #(
        .DEPTH    (NUM_QUEUES),
        .DELTA_W  (DOUBLE_DELTA_W),
        .COUNTER_W(COUNTER_W)
    ) u_counter_ram (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_op_valid(op_valid),
        .i_op_addr (drain ? queue_pointer_r : software_queue_id),
        .i_op_delta(drain ? queue_delta[kind] : '0),
        .i_op_clear(!drain && i_counter_clear),
        .i_op_fresh(queue_fresh),
        .o_value   (queue_value[kind])
    );
  end

  // Bank deltas and counter memory, one word a bank and state
  logic [BANK_DELTA_W-1:0] bank_delta;
  logic                    bank_fresh;
  logic                    bank_op_valid;
  logic [   COUNTER_W-1:0] bank_value;

  ism_stats_deltas #(
      .ENTRIES(BANK_ENTRIES),
      .KINDS  (1),
      .EVENT_W(1),
      .DELTA_W(BANK_DELTA_W)
  ) u_bank_deltas (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_events     (bank_events),
      .i_drain      (drain),
      .i_drain_entry(bank_pointer_r),
      .o_delta      (bank_delta)
  );

  assign bank_fresh = bank_first_pass_r && (drain || (software_bank_entry >= bank_pointer_r));
  assign bank_op_valid = drain ? (bank_first_pass_r || (bank_delta != '0)) :
      (!software_queue && !software_link);

  ism_stats_counter_ram #(
      .DEPTH    (BANK_ENTRIES),
      .DELTA_W  (BANK_DELTA_W),
      .COUNTER_W(COUNTER_W)
  ) u_bank_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_op_valid(bank_op_valid),
      .i_op_addr (drain ? bank_pointer_r : software_bank_entry),
      .i_op_delta(drain ? bank_delta : '0),
      .i_op_clear(!drain && i_counter_clear),
      .i_op_fresh(bank_fresh),
      .o_value   (bank_value)
  );

  // Link-bank deltas and counter memory, one word a bank
  logic [LINK_DELTA_W-1:0] link_delta;
  logic                    link_fresh;
  logic                    link_op_valid;
  logic [   COUNTER_W-1:0] link_value;

  ism_stats_deltas #(
      .ENTRIES(NUM_BANKS),
      .KINDS  (1),
      .EVENT_W(1),
      .DELTA_W(LINK_DELTA_W)
  ) u_link_deltas (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_events     (link_events),
      .i_drain      (drain),
      .i_drain_entry(link_pointer_r),
      .o_delta      (link_delta)
  );

  assign link_fresh = link_first_pass_r && (drain || (software_link_bank >= link_pointer_r));
  assign link_op_valid = drain ? (link_first_pass_r || (link_delta != '0)) : software_link;

  ism_stats_counter_ram #(
      .DEPTH    (NUM_BANKS),
      .DELTA_W  (LINK_DELTA_W),
      .COUNTER_W(COUNTER_W)
  ) u_link_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_op_valid(link_op_valid),
      .i_op_addr (drain ? link_pointer_r : software_link_bank),
      .i_op_delta(drain ? link_delta : '0),
      .i_op_clear(!drain && i_counter_clear),
      .i_op_fresh(link_fresh),
      .o_value   (link_value)
  );

  // Peak depths in flops, because a maximum over 16-bit depths needs no memory pass
  setting_t [NUM_QUEUES-1:0] peak_r;
  setting_t [NUM_QUEUES-1:0] peak_nxt;
  logic                      peak_start;

  assign peak_start = software_start && software_queue
      && (software_word == QUEUE_WORD_W'(WORD_PEAK_DEPTH));

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (peak_start && i_counter_clear && (software_queue_id == QUEUE_W'(queue))) begin
        peak_nxt[queue] = i_queue_depth[queue];
      end else if (i_queue_depth[queue] > peak_r[queue]) begin
        peak_nxt[queue] = i_queue_depth[queue];
      end else begin
        peak_nxt[queue] = peak_r[queue];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_r <= '0;
    end else begin
      peak_r <= peak_nxt;
    end
  end

  // Follow the software operation to its value, three cycles on
  localparam int SOFTWARE_STAGES = 3;

  logic     [SOFTWARE_STAGES-1:0]                   software_valid_r;
  source_e  [SOFTWARE_STAGES-1:0]                   software_source_r;
  logic     [SOFTWARE_STAGES-1:0][QUEUE_WORD_W-1:0] software_word_r;
  setting_t                                         software_peak_r;
  source_e                                          software_source;

  always_comb begin
    if (software_link) begin
      software_source = SOURCE_LINK;
    end else if (!software_queue) begin
      software_source = SOURCE_BANK;
    end else if (software_word == QUEUE_WORD_W'(WORD_PEAK_DEPTH)) begin
      software_source = SOURCE_PEAK;
    end else begin
      software_source = SOURCE_QUEUE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      software_valid_r <= '0;
      software_busy_r  <= 1'b0;
    end else begin
      software_valid_r <= {software_valid_r[SOFTWARE_STAGES-2:0], software_start};
      if (software_start) begin
        software_busy_r <= 1'b1;
      end else if (software_valid_r[SOFTWARE_STAGES-1]) begin
        software_busy_r <= 1'b0;
      end
    end
  end

  // Select the peak of the addressed queue
  setting_t software_peak;

  always_comb begin
    software_peak = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (software_queue_id == QUEUE_W'(queue)) begin
        software_peak = peak_r[queue];
      end
    end
  end

  // Select the addressed word of the queue counters
  logic [COUNTER_W-1:0] software_value;

  always_comb begin
    software_value = '0;
    for (int kind = 0; kind < QUEUE_KINDS; kind++) begin
      if (software_word_r[SOFTWARE_STAGES-1] == QUEUE_WORD_W'(kind)) begin
        software_value = queue_value[kind];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    software_source_r <= {software_source_r[SOFTWARE_STAGES-2:0], software_source};
    software_word_r   <= {software_word_r[SOFTWARE_STAGES-2:0], software_word};
    if (peak_start) begin
      software_peak_r <= software_peak;
    end
  end

  // Return the value before the operation
  always_comb begin
    case (software_source_r[SOFTWARE_STAGES-1])
      SOURCE_PEAK: o_counter_data = COUNTER_W'(software_peak_r);
      SOURCE_BANK: o_counter_data = bank_value;
      SOURCE_LINK: o_counter_data = link_value;
      default: o_counter_data = software_value;
    endcase
  end

  assign o_counter_ready = software_valid_r[SOFTWARE_STAGES-1];

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  ism_check_enable u_check_enable (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_enable(checks_on)
  );

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_counter_valid && !o_counter_ready |=> i_counter_valid && $stable(
      i_counter_addr
  ) && $stable(
      i_counter_clear
  ))
  else $error("%m: counter request dropped or changed before it was taken");

  a_ready_with_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_counter_ready |-> i_counter_valid)
  else $error("%m: counter data returned with no request");

  a_software_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      software_start |=> !software_start [* SOFTWARE_SPACING - 1])
  else $error("%m: software operations closer than the drain bound allows");

  a_counter_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_counter_valid |-> i_counter_addr[2:0] == 3'b000 && (software_queue ? (
      32'(i_counter_addr[13:7]) < NUM_QUEUES && 32'(software_word) <= WORD_PEAK_DEPTH) : software_link ? (
      i_counter_addr[8:7] == 2'b00 && 32'(i_counter_addr[6:3]) < NUM_BANKS) : (
      i_counter_addr[15:9] == ism_csr_pkg::BLOCK_BANK_COUNTERS
      && 32'(i_counter_addr[8:5]) < NUM_BANKS)))
  else $error("%m: counter request to an address that holds no counter");

  a_copy_taken_or_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      cell_valid |-> (i_cell_copies & i_cell_refused) == '0
      && ((i_cell_copies | i_cell_refused) & ~requested_port_map_r) == '0)
  else $error("%m: a decision for a copy outside the frame or both taken and refused");

  a_reason_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      cell_valid_r |-> (cell_refused_r & ~reason_known(
      cell_reason_r
  )) == '0)
  else $error("%m: copy refused for a reason with no counter");

  a_drop_queues_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (!i_copy_pool_drop_valid || 32'(i_copy_pool_drop_queue) < NUM_QUEUES)
      && (!i_flush_valid || 32'(i_flush_queue) < NUM_QUEUES))
  else $error("%m: drop for a queue that does not exist");

  function automatic port_map_t reason_known(drop_reason_e [NUM_PORTS-1:0] reasons);
    port_map_t known;
    for (int port = 0; port < NUM_PORTS; port++) begin
      known[port] = reasons[port] <= DROP_FLUSH;
    end
    return known;
  endfunction
`endif

endmodule
