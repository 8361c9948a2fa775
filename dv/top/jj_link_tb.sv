// ============================================================================
// jj_link_tb.sv : Two jj_dll ends with open PHY ports
// ============================================================================

module jj_link_tb #(
    parameter int unsigned LANES_A   = 16,
    parameter int unsigned DEPTH_A   = 256,
    parameter int unsigned CLASSES_A = 4,
    parameter int unsigned LANES_B   = 16,
    parameter int unsigned DEPTH_B   = 256,
    parameter int unsigned CLASSES_B = 4
) (
    // Clocks and resets
    input logic core_clk,
    input logic apb_clk,
    input logic a_core_rst_n,
    input logic a_apb_rst_n,
    input logic b_core_rst_n,
    input logic b_apb_rst_n,

    // Scan enable of both ends, low except in the scan test
    input logic scan_en,

    // End A streams, tuser carries the per-slot sideband
    input  logic [          2047:0] a_tx_tdata,
    input  logic [            15:0] a_tx_tkeep,
    input  logic [            15:0] a_tx_tuser,
    input  logic                    a_tx_tvalid,
    output logic                    a_tx_tready,
    output logic [CLASSES_A*10-1:0] a_tx_credits,
    input  logic                    a_tx_wake,
    output logic [          2047:0] a_rx_tdata,
    output logic [            15:0] a_rx_tkeep,
    output logic [            48:0] a_rx_tuser,
    output logic                    a_rx_tvalid,
    input  logic                    a_rx_tready,
    input  logic [ CLASSES_A*7-1:0] a_rx_credit_release,

    // End A PHY
    output logic [LANES_A*128-1:0] a_phy_tx_data,
    input  logic                   a_phy_tx_strobe,
    output logic [    LANES_A-1:0] a_phy_tx_lane_en,
    output logic                   a_phy_wake_req,
    input  logic [LANES_A*128-1:0] a_phy_rx_data,
    input  logic                   a_phy_rx_valid,
    output logic [    LANES_A-1:0] a_phy_rx_lane_en,
    input  logic [    LANES_A-1:0] a_phy_rx_lane_up,
    input  logic                   a_phy_wake_det,

    // End A APB and interrupt
    input  logic        a_apb_psel,
    input  logic        a_apb_penable,
    input  logic        a_apb_pwrite,
    input  logic [11:0] a_apb_paddr,
    input  logic [31:0] a_apb_pwdata,
    output logic [31:0] a_apb_prdata,
    output logic        a_apb_pready,
    output logic        a_apb_pslverr,
    output logic        a_irq,

    // End B streams
    input  logic [          2047:0] b_tx_tdata,
    input  logic [            15:0] b_tx_tkeep,
    input  logic [            15:0] b_tx_tuser,
    input  logic                    b_tx_tvalid,
    output logic                    b_tx_tready,
    output logic [CLASSES_B*10-1:0] b_tx_credits,
    input  logic                    b_tx_wake,
    output logic [          2047:0] b_rx_tdata,
    output logic [            15:0] b_rx_tkeep,
    output logic [            48:0] b_rx_tuser,
    output logic                    b_rx_tvalid,
    input  logic                    b_rx_tready,
    input  logic [ CLASSES_B*7-1:0] b_rx_credit_release,

    // End B PHY
    output logic [LANES_B*128-1:0] b_phy_tx_data,
    input  logic                   b_phy_tx_strobe,
    output logic [    LANES_B-1:0] b_phy_tx_lane_en,
    output logic                   b_phy_wake_req,
    input  logic [LANES_B*128-1:0] b_phy_rx_data,
    input  logic                   b_phy_rx_valid,
    output logic [    LANES_B-1:0] b_phy_rx_lane_en,
    input  logic [    LANES_B-1:0] b_phy_rx_lane_up,
    input  logic                   b_phy_wake_det,

    // End B APB and interrupt
    input  logic        b_apb_psel,
    input  logic        b_apb_penable,
    input  logic        b_apb_pwrite,
    input  logic [11:0] b_apb_paddr,
    input  logic [31:0] b_apb_pwdata,
    output logic [31:0] b_apb_prdata,
    output logic        b_apb_pready,
    output logic        b_apb_pslverr,
    output logic        b_irq
);

  // ==========================================================================
  // End A
  // ==========================================================================

  logic [15:0] a_rx_tsop;
  logic [31:0] a_rx_tclass;
  logic        a_rx_tabort;

  assign a_rx_tuser = {a_rx_tabort, a_rx_tclass, a_rx_tsop};

  jj_dll #(
      .LANES  (LANES_A),
      .DEPTH  (DEPTH_A),
      .CLASSES(CLASSES_A)
  ) u_a (
      .core_clk         (core_clk),
      .core_rst_n       (a_core_rst_n),
      .apb_clk          (apb_clk),
      .apb_rst_n        (a_apb_rst_n),
      .scan_en          (scan_en),
      .tx_tdata         (a_tx_tdata),
      .tx_tkeep         (a_tx_tkeep),
      .tx_tsop          (a_tx_tuser),
      .tx_tvalid        (a_tx_tvalid),
      .tx_tready        (a_tx_tready),
      .tx_credits       (a_tx_credits),
      .tx_wake          (a_tx_wake),
      .rx_tdata         (a_rx_tdata),
      .rx_tkeep         (a_rx_tkeep),
      .rx_tsop          (a_rx_tsop),
      .rx_tclass        (a_rx_tclass),
      .rx_tabort        (a_rx_tabort),
      .rx_tvalid        (a_rx_tvalid),
      .rx_tready        (a_rx_tready),
      .rx_credit_release(a_rx_credit_release),
      .phy_tx_data      (a_phy_tx_data),
      .phy_tx_strobe    (a_phy_tx_strobe),
      .phy_tx_lane_en   (a_phy_tx_lane_en),
      .phy_wake_req     (a_phy_wake_req),
      .phy_rx_data      (a_phy_rx_data),
      .phy_rx_valid     (a_phy_rx_valid),
      .phy_rx_lane_en   (a_phy_rx_lane_en),
      .phy_rx_lane_up   (a_phy_rx_lane_up),
      .phy_wake_det     (a_phy_wake_det),
      .apb_psel         (a_apb_psel),
      .apb_penable      (a_apb_penable),
      .apb_pwrite       (a_apb_pwrite),
      .apb_paddr        (a_apb_paddr),
      .apb_pwdata       (a_apb_pwdata),
      .apb_prdata       (a_apb_prdata),
      .apb_pready       (a_apb_pready),
      .apb_pslverr      (a_apb_pslverr),
      .irq              (a_irq)
  );

  // ==========================================================================
  // End B
  // ==========================================================================

  logic [15:0] b_rx_tsop;
  logic [31:0] b_rx_tclass;
  logic        b_rx_tabort;

  assign b_rx_tuser = {b_rx_tabort, b_rx_tclass, b_rx_tsop};

  jj_dll #(
      .LANES  (LANES_B),
      .DEPTH  (DEPTH_B),
      .CLASSES(CLASSES_B)
  ) u_b (
      .core_clk         (core_clk),
      .core_rst_n       (b_core_rst_n),
      .apb_clk          (apb_clk),
      .apb_rst_n        (b_apb_rst_n),
      .scan_en          (scan_en),
      .tx_tdata         (b_tx_tdata),
      .tx_tkeep         (b_tx_tkeep),
      .tx_tsop          (b_tx_tuser),
      .tx_tvalid        (b_tx_tvalid),
      .tx_tready        (b_tx_tready),
      .tx_credits       (b_tx_credits),
      .tx_wake          (b_tx_wake),
      .rx_tdata         (b_rx_tdata),
      .rx_tkeep         (b_rx_tkeep),
      .rx_tsop          (b_rx_tsop),
      .rx_tclass        (b_rx_tclass),
      .rx_tabort        (b_rx_tabort),
      .rx_tvalid        (b_rx_tvalid),
      .rx_tready        (b_rx_tready),
      .rx_credit_release(b_rx_credit_release),
      .phy_tx_data      (b_phy_tx_data),
      .phy_tx_strobe    (b_phy_tx_strobe),
      .phy_tx_lane_en   (b_phy_tx_lane_en),
      .phy_wake_req     (b_phy_wake_req),
      .phy_rx_data      (b_phy_rx_data),
      .phy_rx_valid     (b_phy_rx_valid),
      .phy_rx_lane_en   (b_phy_rx_lane_en),
      .phy_rx_lane_up   (b_phy_rx_lane_up),
      .phy_wake_det     (b_phy_wake_det),
      .apb_psel         (b_apb_psel),
      .apb_penable      (b_apb_penable),
      .apb_pwrite       (b_apb_pwrite),
      .apb_paddr        (b_apb_paddr),
      .apb_pwdata       (b_apb_pwdata),
      .apb_prdata       (b_apb_prdata),
      .apb_pready       (b_apb_pready),
      .apb_pslverr      (b_apb_pslverr),
      .irq              (b_irq)
  );

endmodule
