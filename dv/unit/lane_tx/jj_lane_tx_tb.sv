// ============================================================================
// jj_lane_tx_tb.sv : Flat-port harness for lane transmit tests
// ============================================================================

module jj_lane_tx_tb
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic clk,
    input logic rst,
    input logic link_down,

    input  logic                 enc_valid,
    input  logic [FLIT_BITS-1:0] enc_flit,
    input  logic                 enc_replay,
    output logic                 enc_pop,

    output logic                stamp_take,
    output logic                stamp_data,
    output logic                stamp_aligned,
    input  logic [SEQ_BITS-1:0] stamp_ack,
    input  logic [MSG_BITS-1:0] stamp_msg,
    input  logic                stamp_switch_flit,

    input  logic [WIDTH_CODE_BITS-1:0] tx_width,
    input  logic [      MAX_LANES-1:0] tx_train,
    input  logic                       tx_live,
    input  logic                       tx_aligned,
    input  logic [                1:0] tx_depth,
    input  logic                       tx_flits,
    output logic [      MAX_LANES-1:0] tx_trained,

    input  logic [WIDTH_CODE_BITS-1:0] tx_width_next,
    input  logic                       tx_switch_arm,
    output logic                       tx_switch,
    output logic [       SEQ_BITS-1:0] tx_switch_seq,

    output logic [LANES*WORD_BITS-1:0] phy_tx_data,
    input  logic                       phy_tx_strobe,
    input  logic [          LANES-1:0] phy_tx_lane_en,

    output logic flit_sent,
    output logic replay_sent,
    output logic null_sent
);

  jj_enc_flit_if enc ();
  jj_stamp_if stamp ();
  jj_lane_ctl_if ctl ();

  assign enc.valid         = enc_valid;
  assign enc.flit          = enc_flit;
  assign enc.replay        = enc_replay;
  assign enc_pop           = enc.pop;

  assign stamp.ack         = stamp_ack;
  assign stamp.msg         = stamp_msg;
  assign stamp_take        = stamp.take;
  assign stamp_data        = stamp.data;
  assign stamp_aligned     = stamp.aligned;
  assign stamp.switch_flit = stamp_switch_flit;

  assign ctl.tx_width      = width_e'(tx_width);
  assign ctl.tx_train      = tx_train;
  assign ctl.tx_live       = tx_live;
  assign ctl.tx_aligned    = tx_aligned;
  assign ctl.tx_depth      = depth_code_e'(tx_depth);
  assign ctl.tx_flits      = tx_flits;
  assign tx_trained        = ctl.tx_trained;
  assign ctl.tx_width_next = width_e'(tx_width_next);
  assign ctl.tx_switch_arm = tx_switch_arm;
  assign tx_switch         = ctl.tx_switch;
  assign tx_switch_seq     = ctl.tx_switch_seq;

  jj_lane_tx #(
      .LANES(LANES)
  ) u_lane_tx (
      .clk           (clk),
      .rst           (rst),
      .scan_en       (1'b0),
      .link_down     (link_down),
      .enc           (enc),
      .stamp         (stamp),
      .ctl           (ctl),
      .phy_tx_data   (phy_tx_data),
      .phy_tx_strobe (phy_tx_strobe),
      .phy_tx_lane_en(phy_tx_lane_en),
      .flit_sent     (flit_sent),
      .replay_sent   (replay_sent),
      .null_sent     (null_sent)
  );

endmodule
