// ============================================================================
// jj_power_mgr_chk.sv : Link state and request assertions
// ============================================================================

module jj_power_mgr_chk
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic                      clk,
    input logic                      rst,
    input logic      [          2:0] state,
    input logic                      training,
    input logic                      sched_hold,
    input logic                      req_valid,
    input logic                      req_ready,
    input ctl_type_e                 req_type,
    input logic      [          4:0] req_arg,
    input logic                      link_down,
    input logic                      link_active,
    input logic                      phy_tx_strobe,
    input logic      [    LANES-1:0] phy_tx_lane_en,
    input logic      [    LANES-1:0] phy_rx_lane_en,
    input logic      [MAX_LANES-1:0] tx_train,
    input logic                      tx_flits,
    input logic                      sequence_start,
    input logic                      lane_flits,
    input logic      [    LANES-1:0] tx_mask,
    input logic                      flit_sent,
    input logic                      hold_new,
    input logic                      width_busy,
    input logic                      datapath_sleep,
    input logic                      countdown,
    input logic                      retrain_held,
    input logic                      rx_framing,
    input logic                      far_fresh,
    input logic                      peer_flits
);

  localparam logic [2:0] STATE_INIT = 3'd2;
  localparam logic [2:0] STATE_ACTIVE = 3'd3;
  localparam logic [2:0] STATE_IDLE_ENTRY = 3'd4;
  localparam logic [2:0] STATE_SLEEP = 3'd5;
  localparam logic [2:0] STATE_RETRAIN = 3'd7;

  default clocking @(posedge clk);
  endclocking

  // Armed by the first reset, because flops start from random values
  /* verilator lint_off PROCASSINIT */ logic reset_seen = 1'b0;  // Checker flag, never synthesized
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end

  /* verilator lint_off PROCASSINIT */ logic armed_q = 1'b0;  // Checker flag, never synthesized
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    armed_q <= !rst;
  end

  // ==========================================================================
  // CONTROL requests
  // ==========================================================================

  request_held :
  assert property (disable iff (!reset_seen || rst || sched_hold || !armed_q) armed_q && $past(
      req_valid && !req_ready && !sched_hold
  ) |-> req_valid && $stable(
      {req_type, req_arg}
  ));

  no_request_in_hold :
  assert property (disable iff (!reset_seen || rst || !armed_q) $past(sched_hold) |-> !req_valid);

  // ==========================================================================
  // Link state and lanes
  // ==========================================================================

  state_known :
  assert property (disable iff (!reset_seen || rst || !armed_q) !$isunknown(
      {state, training, link_down, link_active}
  ));

  down_not_active :
  assert property (disable iff (!reset_seen || rst || !armed_q) !(link_down && link_active));

  training_no_flits :
  assert property (disable iff (!reset_seen || rst || !armed_q) training |-> !tx_flits);

  // Outside training only the returning lanes of a widening train
  returning_beside_flits :
  assert property (disable iff (!reset_seen || rst || !armed_q) tx_train != '0 && !training |-> state == 3'd3);

  // No retrain starts while a countdown runs, and a held one starts or
  // gives way to a link-down once the switch flit is taken
  no_retrain_in_countdown :
  assert property (disable iff (!reset_seen || rst || !armed_q) state == STATE_RETRAIN && $past(
      state != STATE_RETRAIN
  ) |-> !$past(
      countdown
  ));

  // Receive framing error, and far training from fresh state after a live
  // training, acted on at once
  framing_error_down :
  assert property (disable iff (!reset_seen || rst || !armed_q) $past(
      rx_framing && state >= STATE_INIT && state != STATE_SLEEP
  ) |-> link_down);

  far_fresh_down :
  assert property (disable iff (!reset_seen || rst || !armed_q) $past(
      far_fresh && !peer_flits && (state == STATE_ACTIVE || state == STATE_IDLE_ENTRY)
  ) |-> link_down);

  held_retrain_starts :
  assert property (disable iff (!reset_seen || rst || !armed_q) $past(
      retrain_held && !countdown
  ) |-> state == STATE_RETRAIN || link_down);

  // ==========================================================================
  // Idle
  // ==========================================================================

  idle_messages_in_null_flits :
  assert property (disable iff (!reset_seen || rst || !armed_q) req_valid && req_ready &&
      (req_type == CTL_IDLE_REQ || req_type == CTL_IDLE_ACK) |=> !flit_sent);

  idle_messages_hold_new :
  assert property (disable iff (!reset_seen || rst || !armed_q) req_valid && req_ready &&
      (req_type == CTL_IDLE_REQ || req_type == CTL_IDLE_ACK) |-> hold_new);

  // A width change due in the cycle of the idle decision is refused
  idle_without_width_change :
  assert property (disable iff (!reset_seen || rst || !armed_q) hold_new |-> !width_busy);

  datapath_sleep_in_sleep :
  assert property (disable iff (!reset_seen || rst || !armed_q) datapath_sleep == (state == STATE_SLEEP));

  receive_lanes_off_in_sleep :
  assert property (disable iff (!reset_seen || rst || !armed_q) state == STATE_SLEEP && $past(
      state == STATE_SLEEP
  ) |-> phy_rx_lane_en == '0);

  lane_enable_on_slot :
  assert property (disable iff (!reset_seen || rst || !armed_q) armed_q && !$past(
      phy_tx_strobe
  ) |-> $stable(
      phy_tx_lane_en
  ));

  // A lane that trains is disabled only at the end of its sequence
  logic [LANES-1:0] sequence_train;

  always_ff @(posedge clk) begin
    if (rst) begin
      sequence_train <= '0;
    end else if (sequence_start) begin
      sequence_train <= tx_train[LANES-1:0] & phy_tx_lane_en;
    end
  end

  training_lane_off_at_boundary :
  assert property (disable iff (!reset_seen || rst || !armed_q) !$past(
      rst || sequence_start
  ) |-> ($past(
      phy_tx_lane_en & sequence_train
  ) & ~phy_tx_lane_en) == '0);

  // Lane transmit gates a lane clock one cycle behind its enable, so a
  // first flit word on a lane enabled in the cycle before is never clocked
  flits_start_on_running_lanes :
  assert property (disable iff (!reset_seen || rst || !armed_q) sequence_start && tx_flits &&
      !lane_flits |-> ($past(
      phy_tx_lane_en
  ) & tx_mask) == tx_mask);

  lanes_off_in_reset :
  assert property (reset_seen && $past(reset_seen && rst) |-> phy_tx_lane_en == '0);

endmodule

bind jj_power_mgr jj_power_mgr_chk #(
    .LANES(LANES)
) u_jj_power_mgr_chk (
    .clk           (clk),
    .rst           (rst),
    .state         (state),
    .training      (training),
    .sched_hold    (sched_hold),
    .req_valid     (ctl.req_valid),
    .req_ready     (ctl.req_ready),
    .req_type      (ctl.req_type),
    .req_arg       (ctl.req_arg),
    .link_down     (link_down),
    .link_active   (link_active),
    .phy_tx_strobe (phy_tx_strobe),
    .phy_tx_lane_en(phy_tx_lane_en),
    .phy_rx_lane_en(phy_rx_lane_en),
    .tx_train      (lane.tx_train),
    .tx_flits      (lane.tx_flits),
    .sequence_start(sequence_start),
    .lane_flits    (lane_flits),
    .tx_mask       (tx_mask),
    .flit_sent     (flit_sent),
    .hold_new      (hold_new),
    .width_busy    (width_busy),
    .datapath_sleep(datapath_sleep),
    .countdown     (ctl.countdown),
    .retrain_held  (own_held || peer_held),
    .rx_framing    (rx_framing),
    .far_fresh     (lane.rx_ts_valid && !lane.rx_ts_live),
    .peer_flits    (train.peer_flits)
);
