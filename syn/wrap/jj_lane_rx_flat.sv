// ============================================================================
// jj_lane_rx_flat.sv : Flat-port synthesis wrapper of the lane receive
// ============================================================================

module jj_lane_rx_flat
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input  logic                       clk,
    input  logic                       rst,
    input  logic [LANES*WORD_BITS-1:0] phy_rx_data,
    input  logic                       phy_rx_valid,
    input  logic [          LANES-1:0] phy_rx_lane_up,
    output logic [          LANES-1:0] ts_lanes,
    output logic [          LANES-1:0] lane_fault,
    output logic                       flit_drop,

    // Rx interface
    output logic  rx_valid,
    output flit_t rx_flit,

    // Ctl interface
    input  width_e                            ctl_rx_width,
    output logic        [      MAX_LANES-1:0] ctl_rx_aligned,
    output logic                              ctl_rx_ts_valid,
    output logic        [WIDTH_CODE_BITS-1:0] ctl_rx_ts_width,
    output depth_code_e                       ctl_rx_ts_depth,
    output logic                              ctl_rx_ts_live,
    input  width_e                            ctl_rx_width_next,
    input  logic                              ctl_rx_switch_arm,
    output logic                              ctl_rx_switch,
    output logic                              ctl_rx_switch_seq_valid,
    output seq_t                              ctl_rx_switch_seq,

    // Peer interface
    input logic peer_valid,
    input hdr_t peer_hdr
);

  jj_rx_flit_if rx ();
  assign rx_valid = rx.valid;
  assign rx_flit  = rx.flit;

  jj_lane_ctl_if ctl ();
  assign ctl.rx_width            = ctl_rx_width;
  assign ctl_rx_aligned          = ctl.rx_aligned;
  assign ctl_rx_ts_valid         = ctl.rx_ts_valid;
  assign ctl_rx_ts_width         = ctl.rx_ts_width;
  assign ctl_rx_ts_depth         = ctl.rx_ts_depth;
  assign ctl_rx_ts_live          = ctl.rx_ts_live;
  assign ctl.rx_width_next       = ctl_rx_width_next;
  assign ctl.rx_switch_arm       = ctl_rx_switch_arm;
  assign ctl_rx_switch           = ctl.rx_switch;
  assign ctl_rx_switch_seq_valid = ctl.rx_switch_seq_valid;
  assign ctl_rx_switch_seq       = ctl.rx_switch_seq;

  jj_peer_if peer ();
  assign peer.valid = peer_valid;
  assign peer.hdr   = peer_hdr;

  jj_lane_rx #(
      .LANES(LANES)
  ) u_unit (
      .clk           (clk),
      .rst           (rst),
      .phy_rx_data   (phy_rx_data),
      .phy_rx_valid  (phy_rx_valid),
      .phy_rx_lane_up(phy_rx_lane_up),
      .rx            (rx.src),
      .ctl           (ctl.rx),
      .peer          (peer.dst),
      .ts_lanes      (ts_lanes),
      .lane_fault    (lane_fault),
      .flit_drop     (flit_drop)
  );

endmodule
