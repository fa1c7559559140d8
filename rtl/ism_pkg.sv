// Insch-MMU shared types

package ism_pkg;

  // Build sizes
`ifdef ISM_BUILD_FORMAL
  localparam int NUM_PORTS = 2;
  localparam int NUM_CLASSES = 2;
  localparam int NUM_BANKS = 4;
  localparam int PAGES_PER_BANK = 8;
`elsif ISM_BUILD_SMALL
  localparam int NUM_PORTS = 6;
  localparam int NUM_CLASSES = 8;
  localparam int NUM_BANKS = 8;
  localparam int PAGES_PER_BANK = 1024;
`else
  localparam int NUM_PORTS = 12;
  localparam int NUM_CLASSES = 8;
  localparam int NUM_BANKS = 16;
  localparam int PAGES_PER_BANK = 2048;
`endif

  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int NUM_PAGES = NUM_BANKS * PAGES_PER_BANK;

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int CLASS_W = $clog2(NUM_CLASSES);
  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int INDEX_W = $clog2(PAGES_PER_BANK);
  localparam int PAGE_W = BANK_W + INDEX_W;
  localparam int PAGE_COUNT_W = $clog2(NUM_PAGES + 1);
  localparam int BANK_COUNT_W = $clog2(PAGES_PER_BANK + 1);

  // Stream and cell geometry
  localparam int BEAT_W = 64;
  localparam int KEEP_W = BEAT_W / 8;
  localparam int CELL_BYTES = 64;
  localparam int CELL_W = CELL_BYTES * 8;
  localparam int BEATS_PER_CELL = CELL_W / BEAT_W;
  localparam int BEAT_IDX_W = $clog2(BEATS_PER_CELL);
  localparam int CELL_BYTE_W = $clog2(CELL_BYTES + 1);

  // Frames
  localparam int LEN_W = 14;
  localparam int MAX_FRAME_LEN = (1 << LEN_W) - 1;
  localparam int MAX_FRAME_CELLS = (MAX_FRAME_LEN + CELL_BYTES - 1) / CELL_BYTES;
  localparam int CELL_COUNT_W = $clog2(MAX_FRAME_CELLS + 1);
  localparam int STREAM_W = 12;
  localparam int REFCOUNT_W = $clog2(NUM_PORTS + 2);

  // Link entry with SECDED over the page ID
  function automatic int secded_check_bits(int data_bits);
    int hamming_bits;
    hamming_bits = 1;
    while ((1 << hamming_bits) < data_bits + hamming_bits + 1) begin
      hamming_bits++;
    end
    return hamming_bits + 1;
  endfunction

  localparam int ECC_W = secded_check_bits(PAGE_W);
  localparam int LINK_W = PAGE_W + ECC_W;

  // Memory read latencies seen by requesters, in cycles from grant to data
  localparam int BANK_READ_LATENCY = 5;
  localparam int LINK_READ_LATENCY = 2;

  // Cycles a data or link macro needs after light sleep ends before it takes an access. A build
  // for macros that need longer sets ISM_LIGHT_SLEEP_WAKE.
`ifdef ISM_LIGHT_SLEEP_WAKE
  localparam int LIGHT_SLEEP_WAKE = `ISM_LIGHT_SLEEP_WAKE;
`else
  localparam int LIGHT_SLEEP_WAKE = 1;
`endif

  // Allocator free-page cache per bank
  localparam int FREE_CACHE_DEPTH = 8;
  localparam int CACHE_LEVEL_W = $clog2(FREE_CACHE_DEPTH + 1);

  // Free-port sources: one walker per port, then reclaim
  localparam int FREE_SOURCE_RECLAIM = NUM_PORTS;
  localparam int NUM_FREE_SOURCES = NUM_PORTS + 1;

  // Leak sweep free source, above reclaim
  localparam int FREE_SOURCE_SWEEP = NUM_FREE_SOURCES;
  localparam int NUM_FREE_REQUESTERS = NUM_FREE_SOURCES + 1;

  // Post-reset initialization, in core cycles after the synchronized release
  localparam int INIT_CYCLES = 16;

  // Register interface
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [LEN_W-1:0] length_t;
  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [CELL_COUNT_W-1:0] cell_count_t;
  typedef logic [NUM_PORTS-1:0] port_map_t;
  typedef logic [CELL_W-1:0] cell_data_t;
  typedef logic [CELL_BYTE_W-1:0] cell_bytes_t;
  typedef logic [ECC_W-1:0] ecc_t;
  typedef logic [REFCOUNT_W-1:0] refcount_t;

  typedef enum logic [1:0] {
    COLOR_GREEN = 2'd0,
    COLOR_YELLOW = 2'd1,
    COLOR_RED = 2'd2
  } color_e;

  // Ingress tuser, sampled on the first beat except error on the last
  typedef struct packed {
    port_map_t port_map;
    stream_t   stream;
    class_t    class_id;
    color_e    color;
    logic      cut_through;
    logic      error;
  } rx_user_t;

  localparam int RX_USER_W = $bits(rx_user_t);

  // Egress tuser, abort valid on the last beat
  /* verilator lint_off SYMRSVDWORD */
  // The field name abort matches a C library symbol; Verilator renames it internally, which is harmless
  typedef struct packed {
    stream_t stream;
    class_t  class_id;
    logic    abort;
  } tx_user_t;
  /* verilator lint_on SYMRSVDWORD */

  localparam int TX_USER_W = $bits(tx_user_t);

  // Cell from an ingress port to the write pipeline
  typedef struct packed {
    logic        first;
    logic        last;
    logic        bad;
    cell_bytes_t bytes;
    length_t     length;
    rx_user_t    user;
  } cell_info_t;

  // Frame handed from the write pipeline to the enqueue FIFO
  typedef struct packed {
    page_t                       head;
    length_t                     length;
    stream_t                     stream;
    class_t                      class_id;
    color_e                      color;
    port_t                       src_port;
    port_map_t                   port_map;
    logic                        cut_through;
    logic                        epoch;
    cell_count_t [NUM_PORTS-1:0] ingress_cells;
  } frame_t;

  // Frame descriptor, stored at the head page
  typedef struct packed {
    length_t length;
    class_t  class_id;
    color_e  color;
    stream_t stream;
    port_t   src_port;
    logic    epoch;
  } descriptor_t;

  // Frame state, stored at the head page in two parts. The copies still referencing a frame
  // are target - ended, modulo 2^REFCOUNT_W, and the writer's reference is writing. The
  // writer's part also keeps the frame's pages, final once writing is clear.
  typedef struct packed {
    refcount_t   target;
    logic        writing;
    cell_count_t cells;
  } frame_writer_t;

  typedef struct packed {
    refcount_t ended;
    logic      lone;
  } frame_readers_t;

  // Cycle stamps that the checks of the release count bound carry with each operation
  localparam int STAMP_W = 8;
  typedef logic [STAMP_W-1:0] stamp_t;

  // Copy entry payload; the next link is kept in its own memory. A cut copy returns
  // its charged cells to Q, which can exceed the cells it sends.
  typedef struct packed {
    page_t   head;
    length_t length;
    stream_t stream;
    port_t   src_port;
    logic    cut_through;
    logic    shared;
    logic    aborted;
    logic    cut;
    cell_count_t charged_cells;
    cell_count_t ingress_cells;
  } copy_t;

  // Frame handed to a walker at a dequeue grant
  typedef struct packed {
    copy_t  copy;
    class_t class_id;
    logic   scheduled;
    logic   bound;
  } walk_t;

  // Cut-through writer state published per ingress port, with the copies refused so far. Until
  // last_placed is set, every committed cell is full and not the frame's last.
  typedef struct packed {
    logic                        active;
    page_t                       head;
    cell_count_t                 committed;
    logic                        last_placed;
    port_map_t                   cut;
    cell_count_t [NUM_PORTS-1:0] cut_cells;
    cell_count_t [NUM_PORTS-1:0] cut_ingress_cells;
  } writer_state_t;

  // Cut-through writer end, sent to the queue unit, with the pages counted as uncharged since its
  // last copy was cut
  typedef struct packed {
    cell_count_t                 uncharged_pages;
    cell_count_t [NUM_PORTS-1:0] charged_cells;
    page_t                       head;
    port_t                       src_port;
    length_t                     length;
    logic                        aborted;
    cell_count_t [NUM_PORTS-1:0] ingress_cells;
    port_map_t                   cut;
    cell_count_t [NUM_PORTS-1:0] cut_cells;
  } writer_end_t;

  // Pages of the releases of one cycle, two frames at most
  localparam int RELEASE_PAGES_W = CELL_COUNT_W + 1;
  typedef logic [RELEASE_PAGES_W-1:0] release_pages_t;

  // Frame release from the frame-state pipeline to reclaim
  typedef struct packed {
    page_t       head;
    cell_count_t cells;
    logic        head_only;
  } release_t;

  // Frame-state operations
  typedef enum logic [1:0] {
    FS_OP_GRANT = 2'd0,
    FS_OP_FINISH = 2'd1,
    FS_OP_WRITER_END = 2'd2,
    FS_OP_FLUSH = 2'd3
  } fs_op_e;

  // Link memory access kinds, reported per bank for the access budget
  typedef enum logic [2:0] {
    LINK_CHAIN_WRITE = 3'd0,
    LINK_WALK_READ = 3'd1,
    LINK_RECLAIM_READ = 3'd2,
    LINK_LIST_PUSH = 3'd3,
    LINK_LIST_POP = 3'd4,
    LINK_NULL_WRITE = 3'd5,
    LINK_SCRUB_READ = 3'd6,
    LINK_SCRUB_WRITE = 3'd7
  } link_kind_e;

  // Value written into the link entry of a page that leaves the bump region
  localparam logic [PAGE_W-1:0] LINK_NULL = '0;

  // Bank read priorities
  typedef enum logic [1:0] {
    READ_PRIO_BEST_EFFORT = 2'd0,
    READ_PRIO_SCHEDULED = 2'd1,
    READ_PRIO_FIRST = 2'd2
  } read_prio_e;

  // Port speed codes
  typedef enum logic [2:0] {
    SPEED_100M = 3'd0,
    SPEED_1G   = 3'd1,
    SPEED_2G5  = 3'd2,
    SPEED_5G   = 3'd3,
    SPEED_10G  = 3'd4
  } speed_e;

  // Active settings seen by the datapath
  typedef struct packed {
    logic [NUM_CLASSES-1:0]          class_scheduled;
    logic [NUM_PORTS-1:0][LEN_W-1:0] port_max_length;
    speed_e [NUM_PORTS-1:0]          port_speed;
    logic [7:0]                      enqueue_backlog_mark;
    logic [7:0]                      reclaim_share;
    logic [15:0]                     light_sleep_idle;
  } settings_t;

  // Top two classes are scheduled out of reset
  localparam logic [NUM_CLASSES-1:0] RESET_CLASS_SCHEDULED = NUM_CLASSES'(3) << (NUM_CLASSES - 2);

  function automatic settings_t reset_settings();
    settings_t settings;
    settings.class_scheduled = RESET_CLASS_SCHEDULED;
    for (int port = 0; port < NUM_PORTS; port++) begin
      settings.port_max_length[port] = LEN_W'(MAX_FRAME_LEN);
      settings.port_speed[port] = SPEED_10G;
    end
    settings.enqueue_backlog_mark = 8'd64;
    settings.reclaim_share = 8'd8;
    settings.light_sleep_idle = 16'd64;
    return settings;
  endfunction

  /* verilator lint_off UNUSEDPARAM */
  // Limits, reset values and interrupt bits are read only by the units that check or raise them
  // Admission settings, applied together by a commit
  localparam int SHIFT_W = 4;
  localparam int SETTING_W = 16;
  localparam int ALPHA_SHIFT_MIN = -6;
  localparam int ALPHA_SHIFT_MAX = 3;
  localparam int COMMIT_MARGIN = 512;

  typedef logic signed [SHIFT_W-1:0] alpha_shift_t;
  typedef logic [SETTING_W-1:0] setting_t;

  typedef struct packed {
    logic         scheduled;
    logic         overflow;
    alpha_shift_t green_shift;
    alpha_shift_t yellow_shift;
  } class_profile_t;

  typedef struct packed {
    class_profile_t [NUM_CLASSES-1:0] class_profile;
    setting_t                         shared_size;
    setting_t [NUM_PORTS-1:0]         ingress_limit;
    setting_t [NUM_QUEUES-1:0]        reservation;
  } admit_settings_t;

  // Power settings
  typedef struct packed {
    logic [4:0]  min_awake;
    setting_t    wake_mark;
    setting_t    drain_mark;
    logic [23:0] dwell;
    setting_t    wake_latency;
    setting_t    pressure_limit;
    setting_t    pressure_window;
  } power_settings_t;

  localparam logic [NUM_CLASSES-1:0] RESET_CLASS_OVERFLOW = RESET_CLASS_SCHEDULED;
  localparam alpha_shift_t RESET_GREEN_SHIFT = 4'sd0;
  localparam alpha_shift_t RESET_YELLOW_SHIFT = -4'sd2;
  localparam setting_t RESET_SHARED_SIZE = SETTING_W'(NUM_PAGES - COMMIT_MARGIN);
  localparam setting_t RESET_INGRESS_LIMIT = SETTING_W'(NUM_PAGES);
  localparam setting_t RESET_SCRUB_INTERVAL = 16'h0400;

  function automatic admit_settings_t reset_admit_settings();
    admit_settings_t settings;
    for (int class_id = 0; class_id < NUM_CLASSES; class_id++) begin
      settings.class_profile[class_id].scheduled = RESET_CLASS_SCHEDULED[class_id];
      settings.class_profile[class_id].overflow = RESET_CLASS_OVERFLOW[class_id];
      settings.class_profile[class_id].green_shift = RESET_GREEN_SHIFT;
      settings.class_profile[class_id].yellow_shift = RESET_YELLOW_SHIFT;
    end
    settings.shared_size = RESET_SHARED_SIZE;
    for (int port = 0; port < NUM_PORTS; port++) begin
      settings.ingress_limit[port] = RESET_INGRESS_LIMIT;
    end
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      settings.reservation[queue] = '0;
    end
    return settings;
  endfunction

  function automatic power_settings_t reset_power_settings();
    power_settings_t settings;
    settings.min_awake = 5'd2;
    settings.wake_mark = 16'h0100;
    settings.drain_mark = SETTING_W'(PAGES_PER_BANK / 2);
    settings.dwell = 24'h001000;
    settings.wake_latency = 16'h0080;
    settings.pressure_limit = 16'h0010;
    settings.pressure_window = 16'h0100;
    return settings;
  endfunction

  // Charges a copy returns when it ends
  typedef struct packed {
    queue_t      queue_id;
    port_t       src_port;
    cell_count_t cells;
    cell_count_t ingress_cells;
  } charge_t;

  // Admission drop reasons, one per counter
  typedef enum logic [2:0] {
    DROP_THRESHOLD = 3'd0,
    DROP_INGRESS_LIMIT = 3'd1,
    DROP_BACKLOG = 3'd2,
    DROP_RED = 3'd3,
    DROP_COPY_POOL = 3'd4,
    DROP_FLUSH = 3'd5
  } drop_reason_e;

  // Interrupt status bits
  localparam int IRQ_W = 16;
  localparam int IRQ_WALK_UNCORRECTABLE = 0;
  localparam int IRQ_LIST_UNCORRECTABLE = 1;
  localparam int IRQ_RECLAIM_UNCORRECTABLE = 2;
  localparam int IRQ_SCRUB_UNCORRECTABLE = 3;
  localparam int IRQ_LINK_CORRECTED = 4;
  localparam int IRQ_DOUBLE_ALLOC = 5;
  localparam int IRQ_DOUBLE_FREE = 6;
  localparam int IRQ_AUDIT_MISMATCH = 7;
  localparam int IRQ_COMMIT_REFUSED = 8;
  localparam int IRQ_COMMIT_APPLIED = 9;
  localparam int IRQ_SWEEP_DONE = 10;
  localparam int IRQ_SWEEP_BLOCKED = 11;
  localparam int IRQ_FLUSH_DONE = 12;
  localparam int IRQ_REBUILD_DONE = 13;
  localparam int IRQ_COPY_POOL_EMPTY = 14;
  localparam int IRQ_PAGE_STALL = 15;
  /* verilator lint_on UNUSEDPARAM */

  // Frame tags that match a flush cut to its frame in admission and the write context. Fewer
  // frames than the tag counts are ever in flight between the two.
  localparam int FRAME_TAG_W = 3;

  typedef logic [FRAME_TAG_W-1:0] frame_tag_t;

  // Link error injection and capture register words
  typedef logic [1:0] link_flip_t;

  typedef struct packed {
    logic        arm;
    logic [11:0] reserved;
    logic        next_push;
    logic        next_chain;
    logic        double_error;
    logic [15:0] page;
  } link_inject_t;

  typedef struct packed {
    logic        valid;
    logic        uncorrectable;
    logic [10:0] reserved;
    link_kind_e  kind;
    logic [15:0] page;
  } link_capture_t;

  // Address helpers
  /* verilator lint_off UNUSEDSIGNAL */
  // Each helper reads one field of the page ID and leaves the other bits unused
  function automatic bank_t page_bank(page_t page);
    return page[PAGE_W-1:INDEX_W];
  endfunction

  function automatic index_t page_index(page_t page);
    return page[INDEX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic queue_t queue_of(port_t port, class_t class_id);
    return QUEUE_W'(port) * QUEUE_W'(NUM_CLASSES) + QUEUE_W'(class_id);
  endfunction

  function automatic cell_count_t cells_of(length_t length);
    logic [LEN_W:0] rounded;
    rounded = {1'b0, length} + (LEN_W + 1)'(CELL_BYTES - 1);
    return CELL_COUNT_W'(rounded >> $clog2(CELL_BYTES));
  endfunction

endpackage
