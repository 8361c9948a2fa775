// ============================================================================
// jj_lane_rx_tb.sv : Lane transmit and receive harness
// ============================================================================

module jj_lane_rx_tb
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic clk,
    input logic rst,

    // Transmit side
    input  logic                 enc_valid,
    input  logic [FLIT_BITS-1:0] enc_flit,
    input  logic                 enc_replay,
    output logic                 enc_pop,

    output logic                stamp_take,
    output logic                stamp_data,
    input  logic [SEQ_BITS-1:0] stamp_ack,
    input  logic [MSG_BITS-1:0] stamp_msg,

    input logic [WIDTH_CODE_BITS-1:0] tx_width,
    input logic [      MAX_LANES-1:0] tx_train,
    input logic                       tx_live,
    input logic                       tx_aligned,
    input logic [                1:0] tx_depth,
    input logic                       tx_flits,

    output logic [LANES*WORD_BITS-1:0] phy_tx_data,
    input  logic                       phy_tx_strobe,

    output logic flit_sent,
    output logic replay_sent,
    output logic null_sent,

    // Receive side
    input logic [LANES*WORD_BITS-1:0] phy_rx_data,
    input logic                       phy_rx_valid,
    input logic [          LANES-1:0] phy_rx_lane_up,

    input  logic [WIDTH_CODE_BITS-1:0] rx_width,
    input  logic [WIDTH_CODE_BITS-1:0] rx_width_next,
    input  logic                       rx_switch_arm,
    output logic                       rx_switch_placed,
    output logic                       rx_switch,
    output logic                       rx_switch_seq_valid,
    output logic [       SEQ_BITS-1:0] rx_switch_seq,
    input  logic                       peer_valid,
    input  logic [       HDR_BITS-1:0] peer_hdr,
    output logic                       rx_valid,
    output logic [      FLIT_BITS-1:0] rx_flit,
    output logic [      MAX_LANES-1:0] rx_aligned,
    output logic                       rx_ts_valid,
    output logic [WIDTH_CODE_BITS-1:0] rx_ts_width,
    output logic [                1:0] rx_ts_depth,
    output logic                       rx_ts_live,
    output logic                       rx_ts_aligned,

    output logic [LANES-1:0] ts_lanes,
    output logic             ts_framed,
    output logic [LANES-1:0] lane_fault,
    output logic             flit_drop
);

  jj_enc_flit_if enc ();
  jj_stamp_if stamp ();
  jj_lane_ctl_if ctl ();
  jj_rx_flit_if rx ();
  jj_peer_if peer ();

  assign enc.valid           = enc_valid;
  assign enc.flit            = enc_flit;
  assign enc.replay          = enc_replay;
  assign enc_pop             = enc.pop;

  assign stamp.ack           = stamp_ack;
  assign stamp.msg           = stamp_msg;
  assign stamp_take          = stamp.take;
  assign stamp_data          = stamp.data;
  assign stamp.switch_flit   = 1'b0;

  assign ctl.tx_width        = width_e'(tx_width);
  assign ctl.tx_train        = tx_train;
  assign ctl.tx_live         = tx_live;
  assign ctl.tx_aligned      = tx_aligned;
  assign ctl.tx_depth        = depth_code_e'(tx_depth);
  assign ctl.tx_flits        = tx_flits;
  assign ctl.rx_width        = width_e'(rx_width);
  assign ctl.rx_width_next   = width_e'(rx_width_next);
  assign ctl.rx_switch_arm   = rx_switch_arm;
  assign ctl.tx_width_next   = width_e'(tx_width);
  assign ctl.tx_switch_arm   = 1'b0;

  assign rx_switch_placed    = ctl.rx_switch_placed;
  assign rx_switch           = ctl.rx_switch;
  assign rx_switch_seq_valid = ctl.rx_switch_seq_valid;
  assign rx_switch_seq       = ctl.rx_switch_seq;
  assign peer.valid          = peer_valid;
  assign peer.hdr            = hdr_t'(peer_hdr);

  assign rx_valid            = rx.valid;
  assign rx_flit             = rx.flit;
  assign rx_aligned          = ctl.rx_aligned;
  assign rx_ts_valid         = ctl.rx_ts_valid;
  assign rx_ts_width         = ctl.rx_ts_width;
  assign rx_ts_depth         = ctl.rx_ts_depth;
  assign rx_ts_live          = ctl.rx_ts_live;
  assign rx_ts_aligned       = ctl.rx_ts_aligned;

  jj_lane_tx #(
      .LANES(LANES)
  ) u_lane_tx (
      .clk           (clk),
      .rst           (rst),
      .scan_en       (1'b0),
      .link_down     (1'b0),
      .enc           (enc),
      .stamp         (stamp),
      .ctl           (ctl),
      .phy_tx_data   (phy_tx_data),
      .phy_tx_strobe (phy_tx_strobe),
      .phy_tx_lane_en({LANES{1'b1}}),
      .flit_sent     (flit_sent),
      .replay_sent   (replay_sent),
      .null_sent     (null_sent)
  );

  jj_lane_rx #(
      .LANES(LANES)
  ) u_lane_rx (
      .clk           (clk),
      .rst           (rst),
      .scan_en       (1'b0),
      .phy_rx_data   (phy_rx_data),
      .phy_rx_valid  (phy_rx_valid),
      .phy_rx_lane_up(phy_rx_lane_up),
      .rx            (rx),
      .ctl           (ctl),
      .peer          (peer),
      .ts_lanes      (ts_lanes),
      .ts_framed     (ts_framed),
      .lane_fault    (lane_fault),
      .flit_drop     (flit_drop)
  );

endmodule
