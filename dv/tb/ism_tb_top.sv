// Top-level testbench wrapper

// Stream ports of one switch port, named for the cocotbext-axi bus prefixes rx<p> and tx<p>
`define ISM_TB_PORTS(p) \
  input  logic                 rx``p``_tvalid, \
  output logic                 rx``p``_tready, \
  input  logic [   BEAT_W-1:0] rx``p``_tdata, \
  input  logic [   KEEP_W-1:0] rx``p``_tkeep, \
  input  logic                 rx``p``_tlast, \
  input  logic [RX_USER_W-1:0] rx``p``_tuser, \
  output logic                 tx``p``_tvalid, \
  input  logic                 tx``p``_tready, \
  output logic [   BEAT_W-1:0] tx``p``_tdata, \
  output logic [   KEEP_W-1:0] tx``p``_tkeep, \
  output logic                 tx``p``_tlast, \
  output logic [TX_USER_W-1:0] tx``p``_tuser,

// Connect slot p to port p of the core, or tie it off when the build has fewer ports
`define ISM_TB_CONNECT(p) \
  if (p < NUM_PORTS) begin : g_port``p \
    assign rx_tvalid[p % NUM_PORTS] = rx``p``_tvalid; \
    assign rx``p``_tready = rx_tready[p % NUM_PORTS]; \
    assign rx_tdata[p % NUM_PORTS] = rx``p``_tdata; \
    assign rx_tkeep[p % NUM_PORTS] = rx``p``_tkeep; \
    assign rx_tlast[p % NUM_PORTS] = rx``p``_tlast; \
    assign rx_tuser[p % NUM_PORTS] = rx``p``_tuser; \
    assign tx``p``_tvalid = tx_tvalid[p % NUM_PORTS]; \
    assign tx_tready[p % NUM_PORTS] = tx``p``_tready; \
    assign tx``p``_tdata = tx_tdata[p % NUM_PORTS]; \
    assign tx``p``_tkeep = tx_tkeep[p % NUM_PORTS]; \
    assign tx``p``_tlast = tx_tlast[p % NUM_PORTS]; \
    assign tx``p``_tuser = tx_tuser[p % NUM_PORTS]; \
  end else begin : g_unused``p \
    assign rx``p``_tready = 1'b0; \
    assign tx``p``_tvalid = 1'b0; \
    assign tx``p``_tdata = '0; \
    assign tx``p``_tkeep = '0; \
    assign tx``p``_tlast = 1'b0; \
    assign tx``p``_tuser = '0; \
  end

module ism_tb_top
  import ism_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_pclk,
  input logic i_presetn,

  `ISM_TB_PORTS(0)
  `ISM_TB_PORTS(1)
  `ISM_TB_PORTS(2)
  `ISM_TB_PORTS(3)
  `ISM_TB_PORTS(4)
  `ISM_TB_PORTS(5)
  `ISM_TB_PORTS(6)
  `ISM_TB_PORTS(7)
  `ISM_TB_PORTS(8)
  `ISM_TB_PORTS(9)
  `ISM_TB_PORTS(10)
  `ISM_TB_PORTS(11)

  input  logic [ NUM_PORTS-1:0]             i_deq_valid,
  input  logic [ NUM_PORTS-1:0][CLASS_W-1:0] i_deq_class,
  output logic [ NUM_PORTS-1:0]             o_deq_ready,
  output logic [NUM_QUEUES-1:0]             o_q_nonempty,
  output logic [NUM_QUEUES-1:0][  LEN_W-1:0] o_q_head_length,
  output logic [NUM_QUEUES-1:0]             o_q_head_bound,

  input  logic                  apb_psel,
  input  logic                  apb_penable,
  input  logic                  apb_pwrite,
  input  logic [APB_ADDR_W-1:0] apb_paddr,
  input  logic [APB_DATA_W-1:0] apb_pwdata,
  input  logic [           3:0] apb_pstrb,
  input  logic [           2:0] apb_pprot,
  output logic [APB_DATA_W-1:0] apb_prdata,
  output logic                  apb_pready,
  output logic                  apb_pslverr,

  output logic o_irq
);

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

  // Per-port slots
  `ISM_TB_CONNECT(0)
  `ISM_TB_CONNECT(1)
  `ISM_TB_CONNECT(2)
  `ISM_TB_CONNECT(3)
  `ISM_TB_CONNECT(4)
  `ISM_TB_CONNECT(5)
  `ISM_TB_CONNECT(6)
  `ISM_TB_CONNECT(7)
  `ISM_TB_CONNECT(8)
  `ISM_TB_CONNECT(9)
  `ISM_TB_CONNECT(10)
  `ISM_TB_CONNECT(11)

  // Hold assertions off until the first core reset, because every register starts from a random value
  logic released_r;

  initial begin
    released_r = 1'b0;
    $assertoff;
  end

  always @(posedge i_clk) begin
    if (!released_r && !i_rst_n) begin
      released_r <= 1'b1;
    end
  end

  always @(posedge i_rst_n) begin
    if (released_r) $asserton;
  end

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
    .i_deq_valid    (i_deq_valid),
    .i_deq_class    (i_deq_class),
    .o_deq_ready    (o_deq_ready),
    .o_q_nonempty   (o_q_nonempty),
    .o_q_head_length(o_q_head_length),
    .o_q_head_bound (o_q_head_bound),
    .i_psel         (apb_psel),
    .i_penable      (apb_penable),
    .i_pwrite       (apb_pwrite),
    .i_paddr        (apb_paddr),
    .i_pwdata       (apb_pwdata),
    .i_pstrb        (apb_pstrb),
    .i_pprot        (apb_pprot),
    .o_prdata       (apb_prdata),
    .o_pready       (apb_pready),
    .o_pslverr      (apb_pslverr),
    .o_irq          (o_irq)
  );

endmodule

`undef ISM_TB_PORTS
`undef ISM_TB_CONNECT
