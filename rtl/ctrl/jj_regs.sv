// ============================================================================
// jj_regs.sv : Control, status, counter and interrupt registers
// ============================================================================

module jj_regs
  import jj_pkg::*;
  import jj_regs_pkg::*;
#(
    parameter  int unsigned LANES        = 16,
    parameter  int unsigned DEPTH        = 256,
    parameter  int unsigned CLASSES      = 4,
    localparam int unsigned REPLAY_BANKS = DEPTH / BANK_ROWS,
    localparam int unsigned ROB_BANKS    = (DEPTH / BANK_ROWS < 2) ? 2 : DEPTH / BANK_ROWS,
    localparam int unsigned INT_BITS     = 14,
    localparam int unsigned EVENTS       = 14,
    localparam int unsigned ENGINES      = 10,
    localparam int unsigned HELD_BITS    = CREDIT_BITS + 1
) (
    input logic clk,
    input logic rst,

    // Access from the APB crossing, executed in one cycle
    input  logic                     acc_valid,
    input  logic                     acc_write,
    input  logic [REG_ADDR_BITS-1:0] acc_addr,
    input  logic [             31:0] acc_wdata,
    output logic [             31:0] acc_rdata,

    // Control
    output logic                                        link_en,
    output logic                                        auto_width,
    output logic                                        idle_en,
    output logic [WIDTH_CODE_BITS-1:0]                  sw_width,
    output logic                                        retrain_req,
    output logic [        CLASSES-1:0][CREDIT_BITS-1:0] adv_credits,
    output logic [               15:0]                  retry_timeout,
    output logic [               15:0]                  goback_timeout,
    output logic [               19:0]                  health_timeout,
    output logic [               19:0]                  train_timeout,
    output logic [               19:0]                  idle_time,
    output logic [               19:0]                  crc_window,
    output logic [                7:0]                  crc_threshold,
    output logic [                7:0]                  width_up,
    output logic [                7:0]                  width_down,

    // Status
    input logic        [                2:0]                link_state,
    input logic        [WIDTH_CODE_BITS-1:0]                tx_width,
    input logic        [WIDTH_CODE_BITS-1:0]                rx_width,
    input depth_code_e                                      peer_depth,
    input logic                                             tx_fatal,
    input logic                                             width_busy,
    input seq_t                                             tx_switch_seq,
    input seq_t                                             rx_switch_seq,
    input seq_t                                             tx_next,
    input seq_t                                             tx_oldest,
    input seq_t                                             rx_ack,
    input seq_t                                             rx_high,
    input logic        [        CLASSES-1:0][HELD_BITS-1:0] credit_held,

    // Lane faults of lane receive, one pulse per fault
    input logic [LANES-1:0] lane_fault,

    // Interrupt events, one pulse per event
    input  logic [INT_BITS-1:0] int_event,
    output logic                irq,

    // Event counter increments (0 to 2) and activity enables
    input logic [      EVENTS-1:0][1:0] event_count,
    input logic [     ENGINES-1:0]      engine_en,
    input logic [REPLAY_BANKS-1:0]      replay_bank_en,
    input logic [   ROB_BANKS-1:0]      rob_bank_en
);

  localparam int unsigned CREDIT_SLOTS = 4;
  localparam int unsigned BANK_SLOTS = 4;
  localparam logic [31:0] ID_VALUE = RESET_ID;
  localparam logic [31:0] PARAMS_VALUE = (LANES << PARAMS_LANES_LSB) |
      (DEPTH << PARAMS_DEPTH_LSB) | (CLASSES << PARAMS_CLASSES_LSB);
  localparam logic [WIDTH_CODE_BITS-1:0] LANES_CODE = WIDTH_CODE_BITS'($clog2(LANES));

  // Writes and reads of one address
  logic write;
  logic [31:0] wdata;

  assign write = acc_valid && acc_write;
  assign wdata = acc_wdata;

  function automatic logic hit(input reg_addr_t addr, input reg_addr_t target);
    return ((addr ^ target) & ~reg_addr_t'(3)) == '0;
  endfunction

  // ==========================================================================
  // Control registers
  // ==========================================================================

  logic [CLASSES-1:0][CREDIT_BITS-1:0] credit_adv;
  logic [15:0] retry_q;
  logic [15:0] goback_q;
  logic [19:0] health_q;
  logic [19:0] train_q;
  logic [19:0] idle_q;
  logic [19:0] window_q;
  logic [7:0] threshold_q;
  logic [7:0] up_q;
  logic [7:0] down_q;
  logic [INT_BITS-1:0] int_enable;

  always_ff @(posedge clk) begin
    if (rst) begin
      link_en     <= 1'b1;
      auto_width  <= 1'b0;
      idle_en     <= 1'b0;
      sw_width    <= LANES_CODE;
      int_enable  <= '0;
      retry_q     <= RESET_RETRY_TIMEOUT[15:0];
      goback_q    <= RESET_GOBACK_TIMEOUT[15:0];
      health_q    <= RESET_HEALTH_TIMEOUT[19:0];
      train_q     <= RESET_TRAIN_TIMEOUT[19:0];
      idle_q      <= RESET_IDLE_TIME[19:0];
      window_q    <= RESET_CRC_WINDOW[19:0];
      threshold_q <= RESET_CRC_THRESHOLD[7:0];
      up_q        <= RESET_WIDTH_THRESH[WIDTH_THRESH_UP_LSB+:8];
      down_q      <= RESET_WIDTH_THRESH[WIDTH_THRESH_DOWN_LSB+:8];
    end else if (write) begin
      if (hit(acc_addr, ADDR_CTRL)) begin
        link_en    <= wdata[CTRL_LINK_EN_LSB];
        auto_width <= wdata[CTRL_AUTO_WIDTH_LSB];
        idle_en    <= wdata[CTRL_IDLE_EN_LSB];
        sw_width   <= wdata[CTRL_SW_WIDTH_LSB+:CTRL_SW_WIDTH_BITS];
      end
      if (hit(acc_addr, ADDR_INT_ENABLE)) begin
        int_enable <= wdata[INT_BITS-1:0];
      end
      if (hit(acc_addr, ADDR_RETRY_TIMEOUT)) begin
        retry_q <= wdata[15:0];
      end
      if (hit(acc_addr, ADDR_GOBACK_TIMEOUT)) begin
        goback_q <= wdata[15:0];
      end
      if (hit(acc_addr, ADDR_HEALTH_TIMEOUT)) begin
        health_q <= wdata[19:0];
      end
      if (hit(acc_addr, ADDR_TRAIN_TIMEOUT)) begin
        train_q <= wdata[19:0];
      end
      if (hit(acc_addr, ADDR_IDLE_TIME)) begin
        idle_q <= wdata[19:0];
      end
      if (hit(acc_addr, ADDR_CRC_WINDOW)) begin
        window_q <= wdata[19:0];
      end
      if (hit(acc_addr, ADDR_CRC_THRESHOLD)) begin
        threshold_q <= wdata[7:0];
      end
      if (hit(acc_addr, ADDR_WIDTH_THRESH)) begin
        up_q   <= wdata[WIDTH_THRESH_UP_LSB+:WIDTH_THRESH_UP_BITS];
        down_q <= wdata[WIDTH_THRESH_DOWN_LSB+:WIDTH_THRESH_DOWN_BITS];
      end
    end
  end

  // Advertised credits, limited to CREDITS_MAX on write
  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_credit_adv
    always_ff @(posedge clk) begin
      if (rst) begin
        credit_adv[cls] <= CREDIT_BITS'(CREDITS_MAX);
      end else if (write && hit(acc_addr, ADDR_CREDIT_ADV0 + reg_addr_t'(CREDIT_SLOTS * cls))) begin
        credit_adv[cls] <= (wdata[CREDIT_BITS-1:0] > CREDIT_BITS'(CREDITS_MAX)) ?
            CREDIT_BITS'(CREDITS_MAX) : wdata[CREDIT_BITS-1:0];
      end
    end
  end

  // A zero timeout acts as one where the specification says so
  assign retry_timeout  = (retry_q == '0) ? 16'd1 : retry_q;
  assign goback_timeout = (goback_q == '0) ? 16'd1 : goback_q;
  assign crc_window     = (window_q == '0) ? 20'd1 : window_q;
  assign health_timeout = health_q;
  assign train_timeout  = train_q;
  assign idle_time      = idle_q;
  assign crc_threshold  = threshold_q;
  assign width_up       = up_q;
  assign width_down     = down_q;
  assign adv_credits    = credit_adv;

  // ==========================================================================
  // Commands
  // ==========================================================================

  logic count_clear;

  always_ff @(posedge clk) begin
    if (rst) begin
      retrain_req <= 1'b0;
    end else begin
      retrain_req <= write && hit(acc_addr, ADDR_CMD) && wdata[CMD_RETRAIN_REQ_LSB];
    end
  end

  assign count_clear = write && hit(acc_addr, ADDR_CMD) && wdata[CMD_CNT_CLEAR_LSB];

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  // A set in the same cycle as a clear wins. irq is registered from the next
  // values, so it follows the status registers without a cycle of lag.

  logic [INT_BITS-1:0] int_status;
  logic [INT_BITS-1:0] int_status_next;
  logic [INT_BITS-1:0] int_enable_next;
  logic [INT_BITS-1:0] int_clear;

  assign int_clear = (write && hit(acc_addr, ADDR_INT_STATUS)) ? wdata[INT_BITS-1:0] : '0;
  assign int_status_next = (int_status & ~int_clear) | int_event;
  assign int_enable_next = (write && hit(
      acc_addr, ADDR_INT_ENABLE
  )) ? wdata[INT_BITS-1:0] : int_enable;

  always_ff @(posedge clk) begin
    if (rst) begin
      int_status <= '0;
      irq        <= 1'b0;
    end else begin
      int_status <= int_status_next;
      irq        <= |(int_status_next & int_enable_next);
    end
  end

  // ==========================================================================
  // Lane faults
  // ==========================================================================
  // A fault in the same cycle as a clear wins, as in INT_STATUS.

  logic [LANES-1:0] lane_fault_q;
  logic [LANES-1:0] lane_fault_clear;

  assign lane_fault_clear = (write && hit(acc_addr, ADDR_LANE_FAULT)) ? wdata[LANES-1:0] : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      lane_fault_q <= '0;
    end else begin
      lane_fault_q <= (lane_fault_q & ~lane_fault_clear) | lane_fault;
    end
  end

  // ==========================================================================
  // Event counters
  // ==========================================================================
  // Event counters saturate. A clear in the same cycle drops the increment.

  logic [EVENTS-1:0][31:0] event_value;

  for (genvar index = 0; index < EVENTS; index++) begin : g_event
    logic [32:0] sum;

    assign sum = {1'b0, event_value[index]} + 33'(event_count[index]);

    always_ff @(posedge clk) begin
      if (rst || count_clear || (write && hit(
              acc_addr, ADDR_FLITS_TX + reg_addr_t'(4 * index)
          ))) begin
        event_value[index] <= '0;
      end else begin
        event_value[index] <= sum[32] ? '1 : sum[31:0];
      end
    end
  end

  // ==========================================================================
  // Activity counters
  // ==========================================================================
  // Activity counters wrap. Index 0 is CYCLES, then the engine stages and
  // WINDOW_FULL in address order.

  logic [ENGINES:0][31:0] engine_value;
  logic [ENGINES:0] engine_inc;

  assign engine_inc = {engine_en, 1'b1};

  for (genvar index = 0; index <= ENGINES; index++) begin : g_engine
    always_ff @(posedge clk) begin
      if (rst || count_clear || (write && hit(
              acc_addr, ADDR_CYCLES + reg_addr_t'(4 * index)
          ))) begin
        engine_value[index] <= '0;
      end else if (engine_inc[index]) begin
        engine_value[index] <= engine_value[index] + 1'b1;
      end
    end
  end

  logic [REPLAY_BANKS-1:0][31:0] replay_value;
  logic [ROB_BANKS-1:0][31:0] rob_value;

  for (genvar bank = 0; bank < REPLAY_BANKS; bank++) begin : g_replay_bank
    always_ff @(posedge clk) begin
      if (rst || count_clear || (write && hit(
              acc_addr, ADDR_REPLAY_BANK0 + reg_addr_t'(BANK_SLOTS * bank)
          ))) begin
        replay_value[bank] <= '0;
      end else if (replay_bank_en[bank]) begin
        replay_value[bank] <= replay_value[bank] + 1'b1;
      end
    end
  end

  for (genvar bank = 0; bank < ROB_BANKS; bank++) begin : g_rob_bank
    always_ff @(posedge clk) begin
      if (rst || count_clear || (write && hit(
              acc_addr, ADDR_ROB_BANK0 + reg_addr_t'(BANK_SLOTS * bank)
          ))) begin
        rob_value[bank] <= '0;
      end else if (rob_bank_en[bank]) begin
        rob_value[bank] <= rob_value[bank] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [31:0] link_status;

  always_comb begin
    link_status = '0;
    link_status[LINK_STATUS_LINK_STATE_LSB+:LINK_STATUS_LINK_STATE_BITS] = link_state;
    link_status[LINK_STATUS_TX_WIDTH_LSB+:LINK_STATUS_TX_WIDTH_BITS] = tx_width;
    link_status[LINK_STATUS_RX_WIDTH_LSB+:LINK_STATUS_RX_WIDTH_BITS] = rx_width;
    link_status[LINK_STATUS_PEER_DEPTH_LSB+:LINK_STATUS_PEER_DEPTH_BITS] = peer_depth;
    link_status[LINK_STATUS_TX_FATAL_LSB] = tx_fatal;
    link_status[LINK_STATUS_WIDTH_BUSY_LSB] = width_busy;
  end

  function automatic logic [31:0] seq_pair(input seq_t low, input seq_t high);
    return {6'd0, high, 6'd0, low};
  endfunction

  always_comb begin
    acc_rdata = '0;
    if (hit(acc_addr, ADDR_ID)) acc_rdata = ID_VALUE;
    if (hit(acc_addr, ADDR_PARAMS)) acc_rdata = PARAMS_VALUE;
    if (hit(acc_addr, ADDR_CTRL)) begin
      acc_rdata[CTRL_LINK_EN_LSB] = link_en;
      acc_rdata[CTRL_AUTO_WIDTH_LSB] = auto_width;
      acc_rdata[CTRL_IDLE_EN_LSB] = idle_en;
      acc_rdata[CTRL_SW_WIDTH_LSB+:CTRL_SW_WIDTH_BITS] = sw_width;
    end
    if (hit(acc_addr, ADDR_INT_STATUS)) acc_rdata = 32'(int_status);
    if (hit(acc_addr, ADDR_INT_ENABLE)) acc_rdata = 32'(int_enable);
    for (int cls = 0; cls < CLASSES; cls++) begin
      if (hit(acc_addr, ADDR_CREDIT_ADV0 + reg_addr_t'(CREDIT_SLOTS * cls))) begin
        acc_rdata = 32'(credit_adv[cls]);
      end
      if (hit(acc_addr, ADDR_CREDIT_HELD0 + reg_addr_t'(CREDIT_SLOTS * cls))) begin
        acc_rdata = 32'(credit_held[cls]);
      end
    end
    if (hit(acc_addr, ADDR_RETRY_TIMEOUT)) acc_rdata = 32'(retry_q);
    if (hit(acc_addr, ADDR_GOBACK_TIMEOUT)) acc_rdata = 32'(goback_q);
    if (hit(acc_addr, ADDR_HEALTH_TIMEOUT)) acc_rdata = 32'(health_q);
    if (hit(acc_addr, ADDR_TRAIN_TIMEOUT)) acc_rdata = 32'(train_q);
    if (hit(acc_addr, ADDR_IDLE_TIME)) acc_rdata = 32'(idle_q);
    if (hit(acc_addr, ADDR_CRC_WINDOW)) acc_rdata = 32'(window_q);
    if (hit(acc_addr, ADDR_CRC_THRESHOLD)) acc_rdata = 32'(threshold_q);
    if (hit(acc_addr, ADDR_WIDTH_THRESH)) acc_rdata = 32'({down_q, up_q});
    if (hit(acc_addr, ADDR_LINK_STATUS)) acc_rdata = link_status;
    if (hit(acc_addr, ADDR_SWITCH_SEQ)) acc_rdata = seq_pair(tx_switch_seq, rx_switch_seq);
    if (hit(acc_addr, ADDR_TX_SEQ)) acc_rdata = seq_pair(tx_next, tx_oldest);
    if (hit(acc_addr, ADDR_RX_SEQ)) acc_rdata = seq_pair(rx_ack, rx_high);
    if (hit(acc_addr, ADDR_LANE_FAULT)) acc_rdata = 32'(lane_fault_q);
    for (int index = 0; index < EVENTS; index++) begin
      if (hit(acc_addr, ADDR_FLITS_TX + reg_addr_t'(4 * index))) acc_rdata = event_value[index];
    end
    for (int index = 0; index <= ENGINES; index++) begin
      if (hit(acc_addr, ADDR_CYCLES + reg_addr_t'(4 * index))) acc_rdata = engine_value[index];
    end
    for (int bank = 0; bank < REPLAY_BANKS; bank++) begin
      if (hit(acc_addr, ADDR_REPLAY_BANK0 + reg_addr_t'(BANK_SLOTS * bank))) begin
        acc_rdata = replay_value[bank];
      end
    end
    for (int bank = 0; bank < ROB_BANKS; bank++) begin
      if (hit(acc_addr, ADDR_ROB_BANK0 + reg_addr_t'(BANK_SLOTS * bank))) begin
        acc_rdata = rob_value[bank];
      end
    end
  end

  // Address bits 1:0 select no register
  logic unused_access;
  assign unused_access = ^acc_addr[1:0];

endmodule
