// Register file map

package ism_csr_pkg;

  import ism_pkg::*;

  typedef logic [APB_ADDR_W-1:0] address_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  // Events of one cycle for the counters, one per bank and one more source at most
  localparam int EVENT_COUNT_W = $clog2(NUM_BANKS + 2);

  typedef logic [EVENT_COUNT_W-1:0] event_count_t;

  // Handshake channels of the register bridge, used in turn
  localparam int CSR_CHANNELS = 2;

  typedef logic [CSR_CHANNELS-1:0] channels_t;

  /* verilator lint_off UNUSEDPARAM */
  // Offsets and bits are read only by the register file modules, which a build may leave out
  // Identification
  localparam word_t ID_VALUE = 32'h49534D01;
  localparam word_t BUILD_VALUE = {8'(INDEX_W), 8'(NUM_BANKS), 8'(NUM_CLASSES), 8'(NUM_PORTS)};

  // Global registers, word index of the offset
  localparam int WORD_ID = 'h00 >> 2;
  localparam int WORD_BUILD = 'h04 >> 2;
  localparam int WORD_COMMIT = 'h08 >> 2;
  localparam int WORD_COMMIT_STATUS = 'h0C >> 2;
  localparam int WORD_STATUS = 'h10 >> 2;
  localparam int WORD_FREE_PAGES = 'h14 >> 2;
  localparam int WORD_SHARED_USE = 'h18 >> 2;
  localparam int WORD_UNCHARGED_PAGES = 'h1C >> 2;
  localparam int WORD_RESERVED_USE = 'h20 >> 2;
  localparam int WORD_STALL_CYCLES = 'h24 >> 2;
  localparam int WORD_IRQ_STATUS = 'h40 >> 2;
  localparam int WORD_IRQ_ENABLE = 'h44 >> 2;
  localparam int WORD_IRQ_SET = 'h48 >> 2;
  localparam int WORD_LINK_CORRECTED = 'h80 >> 2;
  localparam int WORD_LINK_UNCORRECTABLE = 'h84 >> 2;
  localparam int WORD_LINK_CAPTURE = 'h88 >> 2;
  localparam int WORD_LINK_INJECT = 'h8C >> 2;
  localparam int WORD_SCRUB_PASSES = 'h90 >> 2;
  localparam int WORD_LIST_CUTS = 'h94 >> 2;
  localparam int WORD_PAGE_FAULTS = 'h98 >> 2;
  localparam int WORD_PAGE_CAPTURE = 'h9C >> 2;
  localparam int WORD_BANK_AWAKE = 'h100 >> 2;
  localparam int WORD_BANK_DRAINING = 'h104 >> 2;
  localparam int WORD_BANK_LIGHT_SLEEP = 'h108 >> 2;
  localparam int WORD_BANK_REBUILD = 'h10C >> 2;
  localparam int WORD_LINK_LIGHT_SLEEP = 'h110 >> 2;
  localparam int WORD_BANK_FREE = 'h140 >> 2;
  localparam int WORD_SWEEP_CTRL = 'h200 >> 2;
  localparam int WORD_SWEEP_TIMEOUT = 'h204 >> 2;
  localparam int WORD_SWEEP_STATUS = 'h208 >> 2;
  localparam int WORD_AUDIT_STATUS = 'h20C >> 2;
  localparam int WORD_AUDIT_ALLOCATED = 'h210 >> 2;
  localparam int WORD_SWEEP_AUTO = 'h214 >> 2;
  localparam int WORD_FLUSH_CTRL = 'h280 >> 2;
  localparam int WORD_FLUSH_STATUS = 'h284 >> 2;

  // Settings block, word index within the 1 KiB block
  localparam int SETTING_SHARED_SIZE = 'h020 >> 2;
  localparam int SETTING_ENQUEUE_BACKLOG = 'h024 >> 2;
  localparam int SETTING_RECLAIM_SHARE = 'h028 >> 2;
  localparam int SETTING_SCRUB_INTERVAL = 'h02C >> 2;
  localparam int SETTING_LIGHT_SLEEP_IDLE = 'h030 >> 2;
  localparam int SETTING_MIN_AWAKE = 'h034 >> 2;
  localparam int SETTING_WAKE_MARK = 'h038 >> 2;
  localparam int SETTING_DRAIN_MARK = 'h03C >> 2;
  localparam int SETTING_DWELL = 'h040 >> 2;
  localparam int SETTING_WAKE_LATENCY = 'h044 >> 2;
  localparam int SETTING_PRESSURE = 'h048 >> 2;
  localparam int SETTING_PORT = 'h080 >> 2;
  localparam int SETTING_INGRESS_LIMIT = 'h0C0 >> 2;
  localparam int SETTING_RESERVATION = 'h200 >> 2;

  // Blocks of the map, by upper address bits
  localparam logic [3:0] BLOCK_SHADOW = 4'h1;
  localparam logic [3:0] BLOCK_ACTIVE = 4'h3;
  localparam logic [6:0] BLOCK_PORT_COUNTERS = 7'h20;
  localparam logic [6:0] BLOCK_BANK_COUNTERS = 7'h22;
  localparam logic [6:0] BLOCK_LINK_COUNTERS = 7'h23;
  localparam logic [1:0] BLOCK_QUEUE_COUNTERS = 2'b10;

  // Counter words within a port, bank or queue block
  localparam int PORT_COUNTER_WORDS = 6;
  localparam int PORT_WORD_INGRESS_SHARED = 5;
  localparam int QUEUE_WORD_DEPTH = 'h50 >> 2;

  // COMMIT_STATUS reason bits
  localparam int REASON_W = 6;
  localparam int REASON_POOL = 0;
  localparam int REASON_RESERVE = 1;
  localparam int REASON_ALPHA = 2;
  localparam int REASON_PORT = 3;
  localparam int REASON_POWER = 4;
  localparam int REASON_BUSY = 5;
  /* verilator lint_on UNUSEDPARAM */

  // Every setting behind the commit, shadow and active copies alike
  typedef struct packed {
    admit_settings_t                 admit;
    power_settings_t                 power;
    logic [NUM_PORTS-1:0][LEN_W-1:0] port_max_length;
    logic [NUM_PORTS-1:0][2:0]       port_speed;
    logic [7:0]                      enqueue_backlog_mark;
    logic [7:0]                      reclaim_share;
    setting_t                        light_sleep_idle;
    setting_t                        scrub_interval;
  } csr_settings_t;

  function automatic csr_settings_t reset_csr_settings();
    csr_settings_t settings;
    /* verilator lint_off UNUSEDSIGNAL */
    // The scheduled classes are kept in the class profiles instead
    settings_t datapath;
    /* verilator lint_on UNUSEDSIGNAL */
    datapath = reset_settings();
    settings.admit = reset_admit_settings();
    settings.power = reset_power_settings();
    for (int port = 0; port < NUM_PORTS; port++) begin
      settings.port_max_length[port] = datapath.port_max_length[port];
      settings.port_speed[port] = datapath.port_speed[port];
    end
    settings.enqueue_backlog_mark = datapath.enqueue_backlog_mark;
    settings.reclaim_share = datapath.reclaim_share;
    settings.light_sleep_idle = datapath.light_sleep_idle;
    settings.scrub_interval = RESET_SCRUB_INTERVAL;
    return settings;
  endfunction

  // Stages of the reservation sum, four values added per entry and stage
  localparam int SUM_RADIX = 4;

  function automatic int sum_entries(int count, int level);
    int entries;
    entries = count;
    for (int step = 0; step < level; step++) begin
      entries = (entries + SUM_RADIX - 1) / SUM_RADIX;
    end
    return entries;
  endfunction

  function automatic int sum_levels(int count);
    int levels;
    levels = 1;
    while (sum_entries(
        count, levels
    ) > 1) begin
      levels++;
    end
    return levels;
  endfunction

  // Byte lanes to a bit mask
  function automatic word_t lane_mask(logic [3:0] strobe);
    word_t mask;
    for (int lane = 0; lane < 4; lane++) begin
      mask[8*lane+:8] = {8{strobe[lane]}};
    end
    return mask;
  endfunction

  // Settings block decode, on bits [9:0] of the address
  function automatic logic setting_mapped(logic [7:0] word);
    if (word < 8'(SETTING_SHARED_SIZE)) begin
      return 32'(word) < NUM_CLASSES;
    end
    if (word <= 8'(SETTING_PRESSURE)) begin
      return 1'b1;
    end
    if (word[7:4] == 4'(SETTING_PORT >> 4) || word[7:4] == 4'(SETTING_INGRESS_LIMIT >> 4)) begin
      return 32'(word[3:0]) < NUM_PORTS;
    end
    if (word >= 8'(SETTING_RESERVATION)) begin
      return 32'(word - 8'(SETTING_RESERVATION)) < NUM_QUEUES;
    end
    return 1'b0;
  endfunction

  // Whole map decode, true where a register is listed
  function automatic logic address_mapped(address_t address);
    logic [13:0] word;
    word = address[15:2];
    if (address[1:0] != 2'b00) begin
      return 1'b0;
    end
    if (address[15:12] == BLOCK_SHADOW || address[15:12] == BLOCK_ACTIVE) begin
      return address[11:10] == 2'b00 && setting_mapped(address[9:2]);
    end
    if (address[15:9] == BLOCK_PORT_COUNTERS) begin
      return 32'(address[8:5]) < NUM_PORTS && 32'(address[4:2]) < PORT_COUNTER_WORDS;
    end
    if (address[15:9] == BLOCK_BANK_COUNTERS) begin
      return 32'(address[8:5]) < NUM_BANKS;
    end
    if (address[15:9] == BLOCK_LINK_COUNTERS) begin
      return address[8:7] == 2'b00 && 32'(address[6:3]) < NUM_BANKS;
    end
    if (address[15:14] == BLOCK_QUEUE_COUNTERS) begin
      return 32'(address[13:7]) < NUM_QUEUES && 32'(address[6:2]) <= QUEUE_WORD_DEPTH;
    end
    if (word >= 14'(WORD_BANK_FREE) && word < 14'(WORD_BANK_FREE + NUM_BANKS)) begin
      return 1'b1;
    end
    return word <= 14'(WORD_STALL_CYCLES)
        || (word >= 14'(WORD_IRQ_STATUS) && word <= 14'(WORD_IRQ_SET))
        || (word >= 14'(WORD_LINK_CORRECTED) && word <= 14'(WORD_PAGE_CAPTURE))
        || (word >= 14'(WORD_BANK_AWAKE) && word <= 14'(WORD_LINK_LIGHT_SLEEP))
        || (word >= 14'(WORD_SWEEP_CTRL) && word <= 14'(WORD_SWEEP_AUTO))
        || word == 14'(WORD_FLUSH_CTRL)
        || word == 14'(WORD_FLUSH_STATUS);
  endfunction

endpackage
