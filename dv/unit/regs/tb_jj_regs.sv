// ============================================================================
// tb_jj_regs.sv : APB crossing and register file harness
// ============================================================================

module tb_jj_regs
  import jj_pkg::*;
#(
    parameter int unsigned LANES   = 16,
    parameter int unsigned DEPTH   = 256,
    parameter int unsigned CLASSES = 4
) (
    input  logic        core_clk,
    input  logic        core_rst_n,
    input  logic        apb_clk,
    input  logic        apb_rst_n,
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    // Register outputs
    output logic                           link_en,
    output logic                           auto_width,
    output logic                           idle_en,
    output logic [                    2:0] sw_width,
    output logic                           retrain_req,
    output logic [CLASSES*CREDIT_BITS-1:0] adv_credits,
    output logic [                   15:0] retry_timeout,
    output logic [                   15:0] goback_timeout,
    output logic [                   19:0] health_timeout,
    output logic [                   19:0] train_timeout,
    output logic [                   19:0] idle_time,
    output logic [                   19:0] crc_window,
    output logic [                    7:0] crc_threshold,
    output logic [                    7:0] width_up,
    output logic [                    7:0] width_down,
    output logic                           irq,

    // Status and events
    input logic [           2:0] link_state,
    input logic [           2:0] tx_width,
    input logic [           2:0] rx_width,
    input logic [           1:0] peer_depth,
    input logic                  tx_fatal,
    input logic                  width_busy,
    input logic [          39:0] seq_status,
    input logic [          19:0] switch_status,
    input logic [CLASSES*11-1:0] credit_held,
    input logic [     LANES-1:0] lane_fault,
    input logic [          13:0] int_event,
    input logic [          27:0] event_count,
    input logic [           9:0] engine_en,
    input logic [           3:0] replay_bank_en,
    input logic [           3:0] rob_bank_en
);

  localparam int unsigned REPLAY_BANKS = DEPTH / BANK_ROWS;
  localparam int unsigned ROB_BANKS = (DEPTH / BANK_ROWS < 2) ? 2 : DEPTH / BANK_ROWS;

  logic        rst;
  logic        apb_rst;
  logic        core_rst_apb;
  logic        acc_valid;
  logic        acc_write;
  logic [11:0] acc_addr;
  logic [31:0] acc_wdata;
  logic [31:0] acc_rdata;

  jj_reset_sync u_core_reset (
      .clk        (core_clk),
      .rst_n_async(core_rst_n),
      .rst        (rst)
  );

  jj_reset_sync u_apb_reset (
      .clk        (apb_clk),
      .rst_n_async(apb_rst_n),
      .rst        (apb_rst)
  );

  jj_reset_sync u_core_reset_apb (
      .clk        (apb_clk),
      .rst_n_async(core_rst_n),
      .rst        (core_rst_apb)
  );

  jj_apb_cdc u_apb_cdc (
      .apb_clk     (apb_clk),
      .apb_rst     (apb_rst),
      .core_rst_apb(core_rst_apb),
      .psel        (apb_psel),
      .penable     (apb_penable),
      .pwrite      (apb_pwrite),
      .paddr       (apb_paddr),
      .pwdata      (apb_pwdata),
      .prdata      (apb_prdata),
      .pready      (apb_pready),
      .pslverr     (apb_pslverr),
      .clk         (core_clk),
      .rst         (rst),
      .acc_valid   (acc_valid),
      .acc_write   (acc_write),
      .acc_addr    (acc_addr),
      .acc_wdata   (acc_wdata),
      .acc_rdata   (acc_rdata)
  );

  jj_regs #(
      .LANES  (LANES),
      .DEPTH  (DEPTH),
      .CLASSES(CLASSES)
  ) u_regs (
      .clk           (core_clk),
      .rst           (rst),
      .acc_valid     (acc_valid),
      .acc_write     (acc_write),
      .acc_addr      (acc_addr),
      .acc_wdata     (acc_wdata),
      .acc_rdata     (acc_rdata),
      .link_en       (link_en),
      .auto_width    (auto_width),
      .idle_en       (idle_en),
      .sw_width      (sw_width),
      .retrain_req   (retrain_req),
      .adv_credits   (adv_credits),
      .retry_timeout (retry_timeout),
      .goback_timeout(goback_timeout),
      .health_timeout(health_timeout),
      .train_timeout (train_timeout),
      .idle_time     (idle_time),
      .crc_window    (crc_window),
      .crc_threshold (crc_threshold),
      .width_up      (width_up),
      .width_down    (width_down),
      .link_state    (link_state),
      .tx_width      (tx_width),
      .rx_width      (rx_width),
      .peer_depth    (depth_code_e'(peer_depth)),
      .tx_fatal      (tx_fatal),
      .width_busy    (width_busy),
      .tx_switch_seq (switch_status[9:0]),
      .rx_switch_seq (switch_status[19:10]),
      .tx_next       (seq_status[9:0]),
      .tx_oldest     (seq_status[19:10]),
      .rx_ack        (seq_status[29:20]),
      .rx_high       (seq_status[39:30]),
      .credit_held   (credit_held),
      .lane_fault    (lane_fault),
      .int_event     (int_event),
      .irq           (irq),
      .event_count   (event_count),
      .engine_en     (engine_en),
      .replay_bank_en(replay_bank_en[REPLAY_BANKS-1:0]),
      .rob_bank_en   (rob_bank_en[ROB_BANKS-1:0])
  );

  if (REPLAY_BANKS < 4) begin : g_unused_replay
    logic unused_replay;
    assign unused_replay = ^replay_bank_en[3:REPLAY_BANKS];
  end

  if (ROB_BANKS < 4) begin : g_unused_rob
    logic unused_rob;
    assign unused_rob = ^rob_bank_en[3:ROB_BANKS];
  end

endmodule
