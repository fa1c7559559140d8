// Netlist testbench of the top level

`timescale 1ns / 1ps

module ism_netlist_tb;

  import ism_pkg::*;

  localparam real CORE_HALF_PERIOD = 1.175;
  localparam real APB_HALF_PERIOD = 2.5;
  localparam int RESET_CYCLES = 8;
  localparam int CLOSED_EDGES = INIT_CYCLES + 2;
  localparam int KNOWN_CYCLES = 400;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int MAX_BEATS = 64;

  localparam logic [APB_ADDR_W-1:0] ID_ADDRESS = 'h0000;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 'h49534D01;
  localparam logic [APB_ADDR_W-1:0] FLUSH_CTRL_ADDRESS = 'h0280;
  localparam logic [APB_ADDR_W-1:0] FLUSH_STATUS_ADDRESS = 'h0284;
  localparam logic [APB_DATA_W-1:0] FLUSH_START = 32'h8000_0000;

  logic i_clk;
  logic i_rst_n;
  logic i_pclk;
  logic i_presetn;

  logic [NUM_PORTS-1:0]                rx_tvalid;
  logic [NUM_PORTS-1:0]                rx_tready;
  logic [NUM_PORTS-1:0][   BEAT_W-1:0] rx_tdata;
  logic [NUM_PORTS-1:0][   KEEP_W-1:0] rx_tkeep;
  logic [NUM_PORTS-1:0]                rx_tlast;
  logic [NUM_PORTS-1:0][RX_USER_W-1:0] rx_tuser;
  logic [NUM_PORTS-1:0]                tx_tvalid;
  logic [NUM_PORTS-1:0]                tx_tready;
  logic [NUM_PORTS-1:0][   BEAT_W-1:0] tx_tdata;
  logic [NUM_PORTS-1:0][   KEEP_W-1:0] tx_tkeep;
  logic [NUM_PORTS-1:0]                tx_tlast;
  logic [NUM_PORTS-1:0][TX_USER_W-1:0] tx_tuser;

  logic [ NUM_PORTS-1:0]              deq_valid;
  logic [ NUM_PORTS-1:0][CLASS_W-1:0] deq_class;
  logic [ NUM_PORTS-1:0]              deq_ready;
  logic [NUM_QUEUES-1:0]              q_nonempty;
  logic [NUM_QUEUES-1:0][  LEN_W-1:0] q_head_length;
  logic [NUM_QUEUES-1:0]              q_head_bound;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  ism_top u_top (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pclk         (i_pclk),
      .i_presetn      (i_presetn),
      .i_rx_tvalid    (rx_tvalid),
      .o_rx_tready    (rx_tready),
      .i_rx_tdata     (rx_tdata),
      .i_rx_tkeep     (rx_tkeep),
      .i_rx_tlast     (rx_tlast),
      .i_rx_tuser     (rx_tuser),
      .o_tx_tvalid    (tx_tvalid),
      .i_tx_tready    (tx_tready),
      .o_tx_tdata     (tx_tdata),
      .o_tx_tkeep     (tx_tkeep),
      .o_tx_tlast     (tx_tlast),
      .o_tx_tuser     (tx_tuser),
      .i_deq_valid    (deq_valid),
      .i_deq_class    (deq_class),
      .o_deq_ready    (deq_ready),
      .o_q_nonempty   (q_nonempty),
      .o_q_head_length(q_head_length),
      .o_q_head_bound (q_head_bound),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_irq          (irq)
  );

  // Clocks
  initial begin
    i_clk = 1'b0;
    forever #(CORE_HALF_PERIOD) i_clk = ~i_clk;
  end

  initial begin
    i_pclk = 1'b0;
    forever #(APB_HALF_PERIOD) i_pclk = ~i_pclk;
  end

  // Cycle count and watchdog
  int unsigned cycle;
  int errors;

  initial cycle = 0;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $fatal(1, "netlist: watchdog, no end after %0d core cycles", WATCHDOG_CYCLES);
    end
  end

  // Known control outputs from the first open edge on
  logic checking;

  always @(posedge i_clk) begin
    if (checking && $isunknown({rx_tready, tx_tvalid, deq_ready, q_nonempty, irq})) begin
      $error("netlist: unknown control output at cycle %0d: rx_tready %b tx_tvalid %b deq_ready %b irq %b",
             cycle, rx_tready, tx_tvalid, deq_ready, irq);
      errors++;
    end
    if (checking && $isunknown(tx_tvalid & tx_tlast)) begin
      $error("netlist: offered beat with unknown tlast at cycle %0d", cycle);
      errors++;
    end
  end

  always @(posedge i_pclk) begin
    if (checking && $isunknown({pready, pslverr})) begin
      $error("netlist: unknown APB output at cycle %0d: pready %b pslverr %b", cycle, pready, pslverr);
      errors++;
    end
  end

  // Egress capture, one frame per port at a time
  logic [NUM_PORTS-1:0][MAX_BEATS-1:0][BEAT_W-1:0] received_data;
  int received_beats[NUM_PORTS];
  int received_frames[NUM_PORTS];
  int received_bytes[NUM_PORTS];
  logic [NUM_PORTS-1:0][TX_USER_W-1:0] received_user;

  initial begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      received_beats[port] = 0;
      received_frames[port] = 0;
      received_bytes[port] = 0;
    end
  end

  always @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (checking && tx_tvalid[port] && tx_tready[port]) begin
        received_data[port][received_beats[port]] <= tx_tdata[port];
        received_beats[port] <= received_beats[port] + 1;
        received_bytes[port] <= received_bytes[port] + $countones(tx_tkeep[port]);
        if (tx_tlast[port]) begin
          received_user[port] <= tx_tuser[port];
          received_frames[port] <= received_frames[port] + 1;
        end
      end
    end
  end

  // APB access, driven on the falling edge
  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] address,
                            input logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] read_data,
                            output logic error);
    @(negedge i_pclk);
    psel = 1'b1;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = 4'hF;
    @(negedge i_pclk);
    penable = 1'b1;
    do @(posedge i_pclk); while (pready !== 1'b1);
    read_data = prdata;
    error = pslverr;
    @(negedge i_pclk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // Frame bytes from the frame number and byte index
  function automatic logic [7:0] frame_byte(int frame, int index);
    return 8'(frame * 37 + index * 11 + (index >> 8));
  endfunction

  // Send one frame on an ingress port, driven on the falling edge
  task automatic send_frame(int port, int frame, int length, port_map_t port_map, int class_id, int stream);
    rx_user_t user;
    int beats;
    beats = (length + KEEP_W - 1) / KEEP_W;
    user = '0;
    user.port_map = port_map;
    user.stream = stream_t'(stream);
    user.class_id = class_t'(class_id);
    user.color = COLOR_GREEN;
    for (int beat = 0; beat < beats; beat++) begin
      @(negedge i_clk);
      rx_tvalid[port] = 1'b1;
      rx_tuser[port] = user;
      rx_tlast[port] = beat == beats - 1;
      for (int lane = 0; lane < KEEP_W; lane++) begin
        rx_tkeep[port][lane] = beat * KEEP_W + lane < length;
        rx_tdata[port][lane*8+:8] = rx_tkeep[port][lane] ? frame_byte(frame, beat * KEEP_W + lane) : 8'h00;
      end
      do @(posedge i_clk); while (rx_tready[port] !== 1'b1);
    end
    @(negedge i_clk);
    rx_tvalid[port] = 1'b0;
    rx_tlast[port] = 1'b0;
  endtask

  // Request one grant from a queue, and wait for the whole frame on its port
  task automatic dequeue_frame(int port, int class_id, int frame, int length, int stream);
    int frames_before;
    frames_before = received_frames[port];
    @(negedge i_clk);
    received_beats[port] = 0;
    received_bytes[port] = 0;
    deq_valid[port] = 1'b1;
    deq_class[port] = class_t'(class_id);
    do @(posedge i_clk); while (deq_ready[port] !== 1'b1);
    @(negedge i_clk);
    deq_valid[port] = 1'b0;
    wait (received_frames[port] == frames_before + 1);
    @(negedge i_clk);
    check_frame(port, frame, length, class_id, stream);
  endtask

  // Compare a received frame with what was sent
  task automatic check_frame(int port, int frame, int length, int class_id, int stream);
    tx_user_t user;
    int mismatches;
    user = tx_user_t'(received_user[port]);
    mismatches = 0;
    for (int index = 0; index < length; index++) begin
      if (received_data[port][index/KEEP_W][(index%KEEP_W)*8+:8] !== frame_byte(frame, index)) begin
        mismatches++;
      end
    end
    if (received_bytes[port] != length || mismatches != 0 || user.stream !== stream_t'(stream)
        || user.class_id !== class_t'(class_id) || user.abort !== 1'b0) begin
      $error("netlist: port %0d frame %0d: %0d bytes of %0d, %0d bytes differ, tuser %h", port, frame,
             received_bytes[port], length, mismatches, received_user[port]);
      errors++;
    end else begin
      $display("netlist: port %0d received frame %0d, %0d bytes, stream %0d, class %0d", port, frame, length,
               stream, class_id);
    end
  endtask

  // Reset from unknown state, then the post-reset initialization
  task automatic reset_block();
    rx_tvalid = '0;
    rx_tdata = '0;
    rx_tkeep = '0;
    rx_tlast = '0;
    rx_tuser = '0;
    tx_tready = '1;
    deq_valid = '0;
    deq_class = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    checking = 1'b0;
    i_rst_n = 1'b0;
    i_presetn = 1'b0;
    repeat (RESET_CYCLES) @(negedge i_pclk);
    @(negedge i_clk);
    i_rst_n = 1'b1;
    i_presetn = 1'b1;
    repeat (CLOSED_EDGES) @(posedge i_clk);
    @(negedge i_clk);
    checking = 1'b1;
    $display("netlist: reset released, checking control outputs from cycle %0d", cycle);
  endtask

  // Known outputs through idle cycles, requests on every port and a register read
  task automatic test_reset();
    logic [APB_DATA_W-1:0] read_data;
    logic error;
    repeat (KNOWN_CYCLES / 2) @(posedge i_clk);
    @(negedge i_clk);
    deq_valid = '1;
    repeat (KNOWN_CYCLES / 2) @(posedge i_clk);
    @(negedge i_clk);
    deq_valid = '0;
    apb_access(1'b0, ID_ADDRESS, '0, read_data, error);
    if (error !== 1'b0 || read_data !== ID_VALUE) begin
      $error("netlist: ID read gave %h with PSLVERR %b", read_data, error);
      errors++;
    end
    if (!$isunknown(rx_tready) && rx_tready != '1) begin
      $error("netlist: ingress closed after initialization, tready %b", rx_tready);
      errors++;
    end
  endtask

  // A multicast frame to two ports, then a unicast frame removed by a flush
  task automatic test_forward();
    logic [APB_DATA_W-1:0] read_data;
    logic error;
    int flush_queue;
    int polls;

    $display("netlist: multicast of frame 1 from port 0 to ports 1 and 2, class 3");
    send_frame(0, 1, 150, port_map_t'(3'b110), 3, 'h123);
    wait (q_nonempty[1*NUM_CLASSES+3] === 1'b1 && q_nonempty[2*NUM_CLASSES+3] === 1'b1);
    dequeue_frame(1, 3, 1, 150, 'h123);
    dequeue_frame(2, 3, 1, 150, 'h123);

    $display("netlist: frame 2 from port 3 to port 4, class 5, then a flush of its queue");
    flush_queue = 4 * NUM_CLASSES + 5;
    send_frame(3, 2, 200, port_map_t'(1 << 4), 5, 'h2A);
    wait (q_nonempty[flush_queue] === 1'b1);
    apb_access(1'b1, FLUSH_CTRL_ADDRESS, FLUSH_START | flush_queue, read_data, error);
    if (error !== 1'b0) begin
      $error("netlist: flush start ended with PSLVERR %b", error);
      errors++;
    end
    polls = 0;
    do begin
      apb_access(1'b0, FLUSH_STATUS_ADDRESS, '0, read_data, error);
      polls++;
    end while (read_data[0] !== 1'b0 && polls < 100);
    if (read_data[0] !== 1'b0 || read_data[1] !== 1'b0 || read_data[31:16] !== 16'd1
        || read_data[14:8] !== 7'(flush_queue) || q_nonempty[flush_queue] !== 1'b0) begin
      $error("netlist: flush status %h after %0d polls, queue nonempty %b", read_data, polls,
             q_nonempty[flush_queue]);
      errors++;
    end else begin
      $display("netlist: flush of queue %0d removed one copy", flush_queue);
    end

    $display("netlist: frame 3 from port 5 to port 4 through the flushed queue");
    send_frame(5, 3, 64, port_map_t'(1 << 4), 5, 'h3C);
    wait (q_nonempty[flush_queue] === 1'b1);
    dequeue_frame(4, 5, 3, 64, 'h3C);
    if (received_frames[4] != 1 || received_frames[1] != 1 || received_frames[2] != 1) begin
      $error("netlist: frames received on ports 1, 2 and 4: %0d %0d %0d, expected one each",
             received_frames[1], received_frames[2], received_frames[4]);
      errors++;
    end
  endtask

  initial begin
    string test;
    errors = 0;
    if (!$value$plusargs("ism_netlist_test=%s", test)) begin
      test = "reset";
    end
    $display("netlist: test %s, all registers start unknown", test);
    reset_block();
    case (test)
      "reset": test_reset();
      "forward": test_forward();
      default: begin
        $error("netlist: unknown test %s", test);
        errors++;
      end
    endcase
    repeat (20) @(posedge i_clk);
    if (errors != 0) begin
      $fatal(1, "netlist: test %s FAILED with %0d errors at cycle %0d", test, errors, cycle);
    end
    $display("netlist: test %s PASSED at cycle %0d", test, cycle);
    $finish;
  end

endmodule
