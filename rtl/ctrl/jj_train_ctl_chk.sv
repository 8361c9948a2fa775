// ============================================================================
// jj_train_ctl_chk.sv : Training progress and link health assertions
// ============================================================================

module jj_train_ctl_chk (
    input logic        clk,
    input logic        rst,
    input logic        training,
    input logic        linked,
    input logic        health_run,
    input logic        peer_valid,
    input logic        peer_ts,
    input logic        peer_aligned,
    input logic        peer_unaligned,
    input logic        peer_framed,
    input logic        peer_flits,
    input logic [ 6:0] sequences,
    input logic [19:0] train_timer,
    input logic [19:0] health_timer,
    input logic        crc_fail,
    input logic [ 7:0] crc_count,
    input logic [ 7:0] crc_threshold,
    input logic        crc_over
);

  localparam int unsigned TRAIN_SEQUENCES = 64;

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
  // Training progress
  // ==========================================================================

  framed_after_training_word :
  assert property (disable iff (!reset_seen || rst || !armed_q) peer_framed |-> peer_ts);

  flits_after_framed :
  assert property (disable iff (!reset_seen || rst || !armed_q) peer_flits |-> peer_framed);

  sequences_bounded :
  assert property (disable iff (!reset_seen || rst || !armed_q) sequences <= 7'(TRAIN_SEQUENCES));

  sequences_clear_outside_training :
  assert property (disable iff (!reset_seen || rst || !armed_q) !training |=> sequences == '0);

  // Counted only while the far ALIGNED mark is 1
  sequences_need_far_mark :
  assert property (disable iff (!reset_seen || rst || !armed_q) !peer_aligned |=> sequences == '0);

  unaligned_only_before_first_flit :
  assert property (disable iff (!reset_seen || rst || !armed_q) peer_unaligned |-> $past(
      linked && !peer_flits
  ));

  // Only training and the wait for the far first flit are timed
  train_timer_idle :
  assert property (disable iff (!reset_seen || rst || !armed_q) !training && (!linked || peer_flits) |=> train_timer == '0);

  train_timer_restarts_after_training :
  assert property (disable iff (!reset_seen || rst || !armed_q) linked && !$past(
      linked
  ) |=> train_timer == '0);

  // ==========================================================================
  // Link health and CRC failure window
  // ==========================================================================

  health_clear_on_header :
  assert property (disable iff (!reset_seen || rst || !armed_q) !health_run || peer_valid |=> health_timer == '0);

  health_held_before_first_flit :
  assert property (disable iff (!reset_seen || rst || !armed_q) !peer_flits |=> health_timer == '0);

  crc_count_clear_unlinked :
  assert property (disable iff (!reset_seen || rst || !armed_q) !linked |=> crc_count == '0);

  // Also in the last cycle of a window
  crc_failure_counted :
  assert property (disable iff (!reset_seen || rst || !armed_q) linked && crc_fail && crc_threshold == 8'd1 |=> crc_over);

endmodule

bind jj_train_ctl jj_train_ctl_chk u_jj_train_ctl_chk (
    .clk           (clk),
    .rst           (rst),
    .training      (training),
    .linked        (linked),
    .health_run    (health_run),
    .peer_valid    (peer.valid),
    .peer_ts       (peer_ts),
    .peer_aligned  (peer_aligned),
    .peer_unaligned(peer_unaligned),
    .peer_framed   (peer_framed),
    .peer_flits    (peer_flits),
    .sequences     (sequences),
    .train_timer   (train_timer),
    .health_timer  (health_timer),
    .crc_fail      (crc_fail),
    .crc_count     (crc_count),
    .crc_threshold (crc_threshold),
    .crc_over      (crc_over)
);
