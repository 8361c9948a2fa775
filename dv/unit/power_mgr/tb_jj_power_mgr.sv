// ============================================================================
// tb_jj_power_mgr.sv : Flat-port harness for the power manager tests
// ============================================================================

module tb_jj_power_mgr
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 16,
    parameter int unsigned DEPTH = 256
) (
    input logic clk,
    input logic rst,

    input logic        link_en,
    input logic        auto_width,
    input logic        idle_en,
    input logic [ 2:0] sw_width,
    input logic        retrain_req,
    input logic [15:0] retry_timeout,
    input logic [19:0] train_timeout,
    input logic [19:0] health_timeout,
    input logic [19:0] idle_time,
    input logic [19:0] crc_window,
    input logic [ 7:0] crc_threshold,
    input logic [ 7:0] width_up,
    input logic [ 7:0] width_down,

    input  logic             phy_tx_strobe,
    input  logic [LANES-1:0] phy_rx_lane_up,
    output logic [LANES-1:0] phy_tx_lane_en,
    output logic [LANES-1:0] phy_rx_lane_en,
    output logic             phy_wake_req,
    input  logic             phy_wake_det,

    // Lane control, flattened
    output logic [          2:0] tx_width,
    output logic [MAX_LANES-1:0] tx_train,
    output logic                 tx_live,
    output logic                 tx_aligned,
    output logic [          1:0] tx_depth,
    output logic                 tx_flits,
    input  logic [MAX_LANES-1:0] tx_trained,
    output logic [          2:0] rx_width,
    input  logic [MAX_LANES-1:0] rx_aligned,
    input  logic                 rx_ts_valid,
    input  logic [          2:0] rx_ts_width,
    input  logic [          1:0] rx_ts_depth,
    input  logic                 rx_ts_live,
    input  logic                 rx_ts_aligned,
    input  logic [    LANES-1:0] rx_ts_lanes,
    input  logic                 rx_ts_framed,
    input  logic                 rx_flit,
    input  logic                 flit_sent,
    input  logic                 wire_flit,
    output logic [          2:0] tx_width_next,
    output logic                 tx_switch_arm,
    input  logic                 tx_switch,
    input  logic [          9:0] tx_switch_seq,
    output logic [          2:0] rx_width_next,
    output logic                 rx_switch_arm,
    input  logic                 rx_switch_placed,
    input  logic                 rx_switch,
    input  logic                 rx_switch_seq_valid,
    input  logic [          9:0] rx_switch_seq,

    input  logic        peer_valid,
    input  logic [31:0] peer_hdr,
    output logic        req_valid,
    output logic [ 3:0] req_type,
    output logic [ 4:0] req_arg,
    output logic        req_again,
    input  logic        req_ready,
    input  logic        countdown,
    input  logic        peer_heard,
    input  logic        crc_fail,
    input  logic        rx_framing,
    input  logic        replay_empty,
    input  logic        rx_busy,
    input  logic        packer_busy,
    input  logic        tx_tvalid,
    input  logic        tx_wake,
    input  logic        return_pending,
    input  logic        datapath_busy,
    input  logic [ 9:0] rx_ack,

    output logic       link_down,
    output logic       link_active,
    output logic       retrain_done,
    output logic       sched_hold,
    output logic       credit_burst,
    output logic [1:0] peer_depth,
    output logic       hold_new,
    output logic       datapath_sleep,
    output logic [2:0] link_state,
    output logic [2:0] tx_width_status,
    output logic [2:0] rx_width_status,
    output logic       width_busy,
    output logic [9:0] tx_switch_seq_status,
    output logic [9:0] rx_switch_seq_status,
    output logic       link_up_event,
    output logic       link_down_event,
    output logic       train_timeout_event,
    output logic       retrain_event,
    output logic       width_change_event,
    output logic       width_fail_event,
    output logic       idle_enter_event,
    output logic       idle_exit_event
);

  jj_lane_ctl_if lane ();
  jj_peer_if peer ();
  jj_ctl_msg_if ctl ();

  assign tx_width                 = lane.tx_width;
  assign tx_train                 = lane.tx_train;
  assign tx_live                  = lane.tx_live;
  assign tx_aligned               = lane.tx_aligned;
  assign tx_depth                 = lane.tx_depth;
  assign tx_flits                 = lane.tx_flits;
  assign lane.tx_trained          = tx_trained;
  assign rx_width                 = lane.rx_width;
  assign lane.rx_aligned          = rx_aligned;
  assign lane.rx_ts_valid         = rx_ts_valid;
  assign lane.rx_ts_width         = rx_ts_width;
  assign lane.rx_ts_depth         = depth_code_e'(rx_ts_depth);
  assign lane.rx_ts_live          = rx_ts_live;
  assign lane.rx_ts_aligned       = rx_ts_aligned;
  assign tx_width_next            = lane.tx_width_next;
  assign tx_switch_arm            = lane.tx_switch_arm;
  assign lane.tx_switch           = tx_switch;
  assign lane.tx_switch_seq       = tx_switch_seq;
  assign rx_width_next            = lane.rx_width_next;
  assign rx_switch_arm            = lane.rx_switch_arm;
  assign lane.rx_switch_placed    = rx_switch_placed;
  assign lane.rx_switch           = rx_switch;
  assign lane.rx_switch_seq_valid = rx_switch_seq_valid;
  assign lane.rx_switch_seq       = rx_switch_seq;
  assign peer.valid               = peer_valid;
  assign peer.hdr                 = peer_hdr;
  assign req_valid                = ctl.req_valid;
  assign req_type                 = ctl.req_type;
  assign req_arg                  = ctl.req_arg;
  assign req_again                = ctl.req_again;
  assign ctl.req_ready            = req_ready;
  assign ctl.countdown            = countdown;

  depth_code_e peer_depth_code;
  assign peer_depth = peer_depth_code;

  jj_power_mgr #(
      .LANES(LANES),
      .DEPTH(DEPTH)
  ) u_power_mgr (
      .clk                (clk),
      .rst                (rst),
      .link_en            (link_en),
      .auto_width         (auto_width),
      .idle_en            (idle_en),
      .sw_width           (sw_width),
      .retrain_req        (retrain_req),
      .retry_timeout      (retry_timeout),
      .train_timeout      (train_timeout),
      .health_timeout     (health_timeout),
      .idle_time          (idle_time),
      .crc_window         (crc_window),
      .crc_threshold      (crc_threshold),
      .width_up           (width_up),
      .width_down         (width_down),
      .phy_tx_strobe      (phy_tx_strobe),
      .phy_rx_lane_up     (phy_rx_lane_up),
      .phy_tx_lane_en     (phy_tx_lane_en),
      .phy_rx_lane_en     (phy_rx_lane_en),
      .phy_wake_req       (phy_wake_req),
      .phy_wake_det       (phy_wake_det),
      .lane               (lane.pm),
      .rx_ts_lanes        (rx_ts_lanes),
      .rx_ts_framed       (rx_ts_framed),
      .rx_flit            (rx_flit),
      .flit_sent          (flit_sent),
      .wire_flit          (wire_flit),
      .peer               (peer.dst),
      .ctl                (ctl.pm),
      .peer_heard         (peer_heard),
      .crc_fail           (crc_fail),
      .rx_framing         (rx_framing),
      .replay_empty       (replay_empty),
      .rx_busy            (rx_busy),
      .packer_busy        (packer_busy),
      .tx_tvalid          (tx_tvalid),
      .tx_wake            (tx_wake),
      .return_pending     (return_pending),
      .datapath_busy      (datapath_busy),
      .rx_ack             (rx_ack),
      .link_down          (link_down),
      .link_active        (link_active),
      .retrain_done       (retrain_done),
      .sched_hold         (sched_hold),
      .credit_burst       (credit_burst),
      .peer_depth         (peer_depth_code),
      .hold_new           (hold_new),
      .datapath_sleep     (datapath_sleep),
      .link_state         (link_state),
      .tx_width_status    (tx_width_status),
      .rx_width_status    (rx_width_status),
      .width_busy         (width_busy),
      .tx_switch_seq      (tx_switch_seq_status),
      .rx_switch_seq      (rx_switch_seq_status),
      .link_up_event      (link_up_event),
      .link_down_event    (link_down_event),
      .train_timeout_event(train_timeout_event),
      .retrain_event      (retrain_event),
      .width_change_event (width_change_event),
      .width_fail_event   (width_fail_event),
      .idle_enter_event   (idle_enter_event),
      .idle_exit_event    (idle_exit_event)
  );

endmodule
