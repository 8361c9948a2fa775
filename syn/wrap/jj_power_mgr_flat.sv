// ============================================================================
// jj_power_mgr_flat.sv : Flat-port synthesis wrapper of the power manager
// ============================================================================

module jj_power_mgr_flat
  import jj_pkg::*;
#(
    parameter  int unsigned LANES       = 16,
    parameter  int unsigned DEPTH       = 256,
    localparam int unsigned RETRY_BITS  = 16,
    localparam int unsigned TIMER_BITS  = 20,
    localparam int unsigned THRESH_BITS = 8,
    localparam int unsigned STATE_BITS  = 3
) (
    input  logic                              clk,
    input  logic                              rst,
    input  logic                              link_en,
    input  logic        [WIDTH_CODE_BITS-1:0] sw_width,
    input  logic                              retrain_req,
    input  logic        [     RETRY_BITS-1:0] retry_timeout,
    input  logic        [     TIMER_BITS-1:0] train_timeout,
    input  logic        [     TIMER_BITS-1:0] health_timeout,
    input  logic        [     TIMER_BITS-1:0] crc_window,
    input  logic        [    THRESH_BITS-1:0] crc_threshold,
    input  logic                              phy_tx_strobe,
    input  logic        [          LANES-1:0] phy_rx_lane_up,
    output logic        [          LANES-1:0] phy_tx_lane_en,
    output logic        [          LANES-1:0] phy_rx_lane_en,
    output logic                              phy_wake_req,
    input  logic        [          LANES-1:0] rx_ts_lanes,
    input  logic                              rx_flit,
    input  logic                              peer_heard,
    input  logic                              crc_fail,
    input  logic                              rx_framing,
    output logic                              link_down,
    output logic                              link_active,
    output logic                              retrain_done,
    output logic                              sched_hold,
    output logic                              credit_burst,
    output depth_code_e                       peer_depth,
    output logic        [     STATE_BITS-1:0] link_state,
    output logic        [WIDTH_CODE_BITS-1:0] tx_width_status,
    output logic        [WIDTH_CODE_BITS-1:0] rx_width_status,
    output logic                              link_up_event,
    output logic                              link_down_event,
    output logic                              train_timeout_event,
    output logic                              retrain_event,

    // Lane interface
    output width_e lane_tx_width,
    output logic [MAX_LANES-1:0] lane_tx_train,
    output logic lane_tx_live,
    output depth_code_e lane_tx_depth,
    output logic lane_tx_flits,
    output width_e lane_rx_width,
    input logic [MAX_LANES-1:0] lane_rx_aligned,
    input logic lane_rx_ts_valid,
    input logic [WIDTH_CODE_BITS-1:0] lane_rx_ts_width,
    input depth_code_e lane_rx_ts_depth,
    input logic lane_rx_ts_live,

    // Peer interface
    input logic peer_valid,
    input hdr_t peer_hdr,

    // Ctl interface
    output logic ctl_req_valid,
    output ctl_type_e ctl_req_type,
    output logic [CTL_ARG_BITS-1:0] ctl_req_arg,
    input logic ctl_req_ready
);

  jj_lane_ctl_if lane ();
  assign lane_tx_width = lane.tx_width;
  assign lane_tx_train = lane.tx_train;
  assign lane_tx_live = lane.tx_live;
  assign lane_tx_depth = lane.tx_depth;
  assign lane_tx_flits = lane.tx_flits;
  assign lane_rx_width = lane.rx_width;
  assign lane.rx_aligned = lane_rx_aligned;
  assign lane.rx_ts_valid = lane_rx_ts_valid;
  assign lane.rx_ts_width = lane_rx_ts_width;
  assign lane.rx_ts_depth = lane_rx_ts_depth;
  assign lane.rx_ts_live = lane_rx_ts_live;

  jj_peer_if peer ();
  assign peer.valid = peer_valid;
  assign peer.hdr   = peer_hdr;

  jj_ctl_msg_if ctl ();
  assign ctl_req_valid = ctl.req_valid;
  assign ctl_req_type  = ctl.req_type;
  assign ctl_req_arg   = ctl.req_arg;
  assign ctl.req_ready = ctl_req_ready;

  jj_power_mgr #(
      .LANES(LANES),
      .DEPTH(DEPTH)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .link_en(link_en),
      .sw_width(sw_width),
      .retrain_req(retrain_req),
      .retry_timeout(retry_timeout),
      .train_timeout(train_timeout),
      .health_timeout(health_timeout),
      .crc_window(crc_window),
      .crc_threshold(crc_threshold),
      .phy_tx_strobe(phy_tx_strobe),
      .phy_rx_lane_up(phy_rx_lane_up),
      .phy_tx_lane_en(phy_tx_lane_en),
      .phy_rx_lane_en(phy_rx_lane_en),
      .phy_wake_req(phy_wake_req),
      .lane(lane.pm),
      .rx_ts_lanes(rx_ts_lanes),
      .rx_flit(rx_flit),
      .peer(peer.dst),
      .ctl(ctl.pm),
      .peer_heard(peer_heard),
      .crc_fail(crc_fail),
      .rx_framing(rx_framing),
      .link_down(link_down),
      .link_active(link_active),
      .retrain_done(retrain_done),
      .sched_hold(sched_hold),
      .credit_burst(credit_burst),
      .peer_depth(peer_depth),
      .link_state(link_state),
      .tx_width_status(tx_width_status),
      .rx_width_status(rx_width_status),
      .link_up_event(link_up_event),
      .link_down_event(link_down_event),
      .train_timeout_event(train_timeout_event),
      .retrain_event(retrain_event)
  );

endmodule
