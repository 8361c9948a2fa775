// ============================================================================
// m112_miter.sv : Training control against mutant M112 from reset
// ============================================================================

module m112_miter
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic                              clk,
    input logic                              rst,
    input logic        [               19:0] train_timeout,
    input logic        [               19:0] health_timeout,
    input logic        [               19:0] crc_window,
    input logic        [                7:0] crc_threshold,
    input logic                              enabled,
    input logic                              own_live,
    input logic                              waking,
    input logic                              in_init,
    input logic                              linked,
    input logic                              health_run,
    input logic                              training,
    input logic                              start_training,
    input width_e                            rx_width_next,
    input logic                              sequence_start,
    input logic                              sequence_end,
    input logic                              lane_training,
    input logic        [          LANES-1:0] rx_aligned,
    input logic                              rx_ts_valid,
    input logic        [WIDTH_CODE_BITS-1:0] rx_ts_width,
    input depth_code_e                       rx_ts_depth,
    input logic                              rx_ts_live,
    input logic                              rx_ts_aligned,
    input logic                              rx_switch,
    input logic                              peer_valid,
    input hdr_t                              peer_hdr,
    input logic        [          LANES-1:0] rx_ts_lanes,
    input logic                              rx_ts_framed,
    input logic                              rx_flit,
    input logic                              crc_fail
);

  logic started = 1'b0;
  logic rst_q;

  // Compared below, so left out of pairs.svh
  localparam string UNPAIRED = "count_ready_q";

  always_ff @(posedge clk) begin
    started <= 1'b1;
    rst_q   <= rst;
  end

  // ==========================================================================
  // Both copies
  // ==========================================================================

  jj_peer_if peer ();
  jj_train_if #(.LANES(LANES)) train_clean ();
  jj_train_if #(.LANES(LANES)) train_mutant ();

  assign peer.valid = peer_valid;
  assign peer.hdr   = peer_hdr;

  jj_train_ctl #(
      .LANES(LANES)
  ) u_clean (
      .clk           (clk),
      .rst           (rst),
      .train_timeout (train_timeout),
      .health_timeout(health_timeout),
      .crc_window    (crc_window),
      .crc_threshold (crc_threshold),
      .enabled       (enabled),
      .own_live      (own_live),
      .waking        (waking),
      .in_init       (in_init),
      .linked        (linked),
      .health_run    (health_run),
      .training      (training),
      .start_training(start_training),
      .rx_width_next (rx_width_next),
      .sequence_start(sequence_start),
      .sequence_end  (sequence_end),
      .lane_training (lane_training),
      .rx_aligned    (rx_aligned),
      .rx_ts_valid   (rx_ts_valid),
      .rx_ts_width   (rx_ts_width),
      .rx_ts_depth   (rx_ts_depth),
      .rx_ts_live    (rx_ts_live),
      .rx_ts_aligned (rx_ts_aligned),
      .rx_switch     (rx_switch),
      .peer          (peer.dst),
      .rx_ts_lanes   (rx_ts_lanes),
      .rx_ts_framed  (rx_ts_framed),
      .rx_flit       (rx_flit),
      .crc_fail      (crc_fail),
      .train         (train_clean.ctl)
  );

  jj_train_ctl_mutant #(
      .LANES(LANES)
  ) u_mutant (
      .clk           (clk),
      .rst           (rst),
      .train_timeout (train_timeout),
      .health_timeout(health_timeout),
      .crc_window    (crc_window),
      .crc_threshold (crc_threshold),
      .enabled       (enabled),
      .own_live      (own_live),
      .waking        (waking),
      .in_init       (in_init),
      .linked        (linked),
      .health_run    (health_run),
      .training      (training),
      .start_training(start_training),
      .rx_width_next (rx_width_next),
      .sequence_start(sequence_start),
      .sequence_end  (sequence_end),
      .lane_training (lane_training),
      .rx_aligned    (rx_aligned),
      .rx_ts_valid   (rx_ts_valid),
      .rx_ts_width   (rx_ts_width),
      .rx_ts_depth   (rx_ts_depth),
      .rx_ts_live    (rx_ts_live),
      .rx_ts_aligned (rx_ts_aligned),
      .rx_switch     (rx_switch),
      .peer          (peer.dst),
      .rx_ts_lanes   (rx_ts_lanes),
      .rx_ts_framed  (rx_ts_framed),
      .rx_flit       (rx_flit),
      .crc_fail      (crc_fail),
      .train         (train_mutant.ctl)
  );

  // ==========================================================================
  // Environment and comparison
  // ==========================================================================
  // Every input is free after the first reset cycle, which is left out of
  // the comparison because each copy starts from its own arbitrary state.
  // count_ready_q is compared only after a cycle out of reset.

  always_comb begin
    if (!started) begin
      assume (rst);
    end
    if (started && !rst_q) begin
      assert (u_clean.count_ready_q == u_mutant.count_ready_q);
    end
    if (started && rst_q) begin
      assert (!u_clean.count_ready_q);
    end
  end

  `include "pairs.svh"

endmodule
