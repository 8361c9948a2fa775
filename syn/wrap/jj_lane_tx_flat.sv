// ============================================================================
// jj_lane_tx_flat.sv : Flat-port synthesis wrapper of the lane transmit
// ============================================================================

module jj_lane_tx_flat
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input  logic                       clk,
    input  logic                       rst,
    input  logic                       link_down,
    output logic [LANES*WORD_BITS-1:0] phy_tx_data,
    input  logic                       phy_tx_strobe,
    input  logic [          LANES-1:0] phy_tx_lane_en,
    output logic                       flit_sent,
    output logic                       replay_sent,
    output logic                       null_sent,

    // Enc interface
    input  logic  enc_valid,
    input  flit_t enc_flit,
    input  logic  enc_replay,
    output logic  enc_pop,

    // Stamp interface
    output logic stamp_take,
    output logic stamp_data,
    output logic stamp_aligned,
    input  seq_t stamp_ack,
    input  msg_t stamp_msg,
    input  logic stamp_switch_flit,

    // Ctl interface
    input width_e ctl_tx_width,
    input logic [MAX_LANES-1:0] ctl_tx_train,
    input logic ctl_tx_live,
    input depth_code_e ctl_tx_depth,
    input logic ctl_tx_flits,
    input width_e ctl_tx_width_next,
    input logic ctl_tx_switch_arm,
    output logic ctl_tx_switch,
    output seq_t ctl_tx_switch_seq
);

  jj_enc_flit_if enc ();
  assign enc.valid = enc_valid;
  assign enc.flit = enc_flit;
  assign enc.replay = enc_replay;
  assign enc_pop = enc.pop;

  jj_stamp_if stamp ();
  assign stamp_take = stamp.take;
  assign stamp_data = stamp.data;
  assign stamp_aligned = stamp.aligned;
  assign stamp.ack = stamp_ack;
  assign stamp.msg = stamp_msg;
  assign stamp.switch_flit = stamp_switch_flit;

  jj_lane_ctl_if ctl ();
  assign ctl.tx_width = ctl_tx_width;
  assign ctl.tx_train = ctl_tx_train;
  assign ctl.tx_live = ctl_tx_live;
  assign ctl.tx_depth = ctl_tx_depth;
  assign ctl.tx_flits = ctl_tx_flits;
  assign ctl.tx_width_next = ctl_tx_width_next;
  assign ctl.tx_switch_arm = ctl_tx_switch_arm;
  assign ctl_tx_switch = ctl.tx_switch;
  assign ctl_tx_switch_seq = ctl.tx_switch_seq;

  jj_lane_tx #(
      .LANES(LANES)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .link_down(link_down),
      .enc(enc.dst),
      .stamp(stamp.lane),
      .ctl(ctl.tx),
      .phy_tx_data(phy_tx_data),
      .phy_tx_strobe(phy_tx_strobe),
      .phy_tx_lane_en(phy_tx_lane_en),
      .flit_sent(flit_sent),
      .replay_sent(replay_sent),
      .null_sent(null_sent)
  );

endmodule
