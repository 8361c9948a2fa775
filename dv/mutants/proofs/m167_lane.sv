// ============================================================================
// m167_lane.sv : Lane transmit reads no width of the reset window
// ============================================================================

module m167_lane
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic clk,
    input logic rst,
    input logic scan_en,
    input logic link_down,
    input logic close,

    input logic                 enc_valid,
    input logic [FLIT_BITS-1:0] enc_flit,
    input logic                 enc_replay,

    input logic [SEQ_BITS-1:0] stamp_ack,
    input logic [MSG_BITS-1:0] stamp_msg,
    input logic                stamp_switch_flit,

    input logic [WIDTH_CODE_BITS-1:0] tx_width,
    input logic [      MAX_LANES-1:0] tx_train,
    input logic                       tx_live,
    input logic                       tx_aligned,
    input logic [                1:0] tx_depth,
    input logic                       tx_flits,
    input logic [WIDTH_CODE_BITS-1:0] tx_width_next,
    input logic                       tx_switch_arm,

    input logic             phy_tx_strobe,
    input logic [LANES-1:0] phy_tx_lane_en
);

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // ==========================================================================
  // Lane transmit
  // ==========================================================================

  jj_enc_flit_if enc ();
  jj_stamp_if stamp ();
  jj_lane_ctl_if ctl ();

  assign enc.valid         = enc_valid;
  assign enc.flit          = enc_flit;
  assign enc.replay        = enc_replay;
  assign stamp.ack         = stamp_ack;
  assign stamp.msg         = stamp_msg;
  assign stamp.switch_flit = stamp_switch_flit;
  assign ctl.tx_width      = width_e'(tx_width);
  assign ctl.tx_train      = tx_train;
  assign ctl.tx_live       = tx_live;
  assign ctl.tx_aligned    = tx_aligned;
  assign ctl.tx_depth      = depth_code_e'(tx_depth);
  assign ctl.tx_flits      = tx_flits;
  assign ctl.tx_width_next = width_e'(tx_width_next);
  assign ctl.tx_switch_arm = tx_switch_arm;

  jj_lane_tx #(
      .LANES(LANES)
  ) u_lane (
      .clk           (clk),
      .rst           (rst),
      .scan_en       (scan_en),
      .link_down     (link_down),
      .enc           (enc),
      .stamp         (stamp),
      .ctl           (ctl),
      .phy_tx_data   (),
      .phy_tx_strobe (phy_tx_strobe),
      .phy_tx_lane_en(phy_tx_lane_en),
      .flit_sent     (),
      .replay_sent   (),
      .null_sent     ()
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The power manager miter proves the two transmit widths equal outside a
  // window that runs from a reset cycle to the first fresh training, and
  // every lane disabled, untrained and without flits inside it. Here the
  // window closes on the free input close.

  logic open = 1'b1;

  always_ff @(posedge clk) begin
    if (rst) begin
      open <= 1'b1;
    end else if (close) begin
      open <= 1'b0;
    end
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
    if (open) begin
      assume (phy_tx_lane_en == '0 && tx_train == '0 && !tx_flits && !tx_switch_arm);
    end
  end

  // ==========================================================================
  // Width of the window
  // ==========================================================================
  // The selected width carries a value of the window when it comes from the
  // inputs inside the window, or from width_q while that holds one. It is
  // then read only into width_q: no lane trains, no flit word is sent and no
  // switch flit starts. The other readers of the width are the flit length,
  // the stripe, the held copy of the stamp and the WIDTH field of the
  // training words, each gated by a flit or a training word.

  logic from_inputs;
  logic window_width;
  logic window_held = 1'b1;

  assign from_inputs  = u_lane.switching || (u_lane.boundary && !u_lane.flits_q);
  assign window_width = from_inputs ? open : window_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      window_held <= 1'b0;
    end else if (phy_tx_strobe) begin
      window_held <= window_width;
    end
  end

  always_comb begin
    if (started && window_width) begin
      assert (!u_lane.flits && u_lane.train == '0 && !u_lane.switching);
    end
    if (started && (open || window_held)) begin
      assert (!u_lane.flits_q && u_lane.train_q == '0 && u_lane.index == '0);
    end
  end

endmodule
