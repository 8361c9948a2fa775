// ============================================================================
// jj_width_ctl_chk.sv : Width change handshake assertions
// ============================================================================

module jj_width_ctl_chk
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      auto_width,
    input logic                      tx_keep,
    input logic                      rx_keep,
    input width_e                    tx_width,
    input width_e                    tx_width_next,
    input logic                      tx_switch_arm,
    input logic                      tx_switch,
    input logic                      sequence_end,
    input logic                      tx_lanes_off,
    input logic   [       LANES-1:0] tx_returning,
    input logic   [       LANES-1:0] tx_trained,
    input width_e                    rx_width,
    input width_e                    rx_width_next,
    input logic                      rx_switch_arm,
    input logic                      rx_switch,
    input logic                      tx_busy,
    input logic                      grant_late,
    input width_e                    tx_new,
    input width_e                    target,
    input logic                      request_want,
    input logic                      request_done,
    input logic                      grant_want,
    input logic   [CTL_ARG_BITS-1:0] grant_arg,
    input logic                      grant_done,
    input logic                      rx_aligning
);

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
  // Transmit side
  // ==========================================================================

  tx_arm_dropped_on_retrain :
  assert property (disable iff (!reset_seen || rst || !armed_q) !tx_keep |-> !tx_switch_arm);

  tx_next_only_when_armed :
  assert property (disable iff (!reset_seen || rst || !armed_q) !tx_busy |-> tx_width_next == tx_width);

  tx_arm_held :
  assert property (disable iff (!reset_seen || rst || !armed_q) $past(
      tx_switch_arm && !tx_switch
  ) && tx_keep |-> tx_switch_arm && $stable(
      tx_width_next
  ));

  tx_switch_when_armed :
  assert property (disable iff (!reset_seen || rst || !armed_q) tx_switch |-> tx_switch_arm || $past(
      tx_switch_arm
  ));

  // Lane enables follow the width, so it moves only where no flit is part sent
  tx_width_at_boundary :
  assert property (disable iff (!reset_seen || rst || !armed_q) armed_q && $changed(
      tx_width
  ) |-> $past(
      tx_switch || sequence_end || tx_lanes_off
  ));

  tx_request_in_change :
  assert property (disable iff (!reset_seen || rst || !armed_q) request_want |-> tx_busy);

  tx_request_dropped :
  assert property (disable iff (!reset_seen || rst || !armed_q) !tx_keep |-> !request_want);

  // With AUTO_WIDTH an abandoned width stays the target, so it is not asked
  // for again by the next load window
  abandoned_width_kept :
  assert property (disable iff (!reset_seen || rst || !armed_q) auto_width && $past(
      auto_width && grant_late && tx_keep
  ) |-> target == $past(
      tx_new
  ));

  // Every returning lane has sent a whole sequence before any WIDTH_REQ
  request_after_training :
  assert property (disable iff (!reset_seen || rst || !armed_q) request_want |-> (tx_returning &
      ~tx_trained) == '0);

  // The arm follows a WIDTH_REQ stamped in the same change
  /* verilator lint_off PROCASSINIT */ logic request_stamped = 1'b0;  // Checker flag, never synthesized
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst || !tx_busy) begin
      request_stamped <= 1'b0;
    end else if (request_done) begin
      request_stamped <= 1'b1;
    end
  end

  tx_arm_after_request :
  assert property (disable iff (!reset_seen || rst || !armed_q) tx_switch_arm |-> request_stamped);

  returning_idle :
  assert property (disable iff (!reset_seen || rst || !armed_q) !tx_busy |-> tx_returning == '0);

  // ==========================================================================
  // Receive side
  // ==========================================================================

  rx_arm_dropped_on_retrain :
  assert property (disable iff (!reset_seen || rst || !armed_q) !rx_keep |-> !rx_switch_arm);

  rx_grant_dropped_on_retrain :
  assert property (disable iff (!reset_seen || rst || !armed_q) armed_q && $past(
      !rx_keep
  ) |-> !grant_want);

  rx_grant_withheld_on_drop :
  assert property (disable iff (!reset_seen || rst || !armed_q) !rx_keep |-> !grant_want);

  rx_next_only_when_armed :
  assert property (disable iff (!reset_seen || rst || !armed_q) !rx_switch_arm && rx_keep |-> rx_width_next ==
      rx_width);

  // A widening is granted only once its returning lanes align, and a
  // waiting grant keeps its width until it is stamped
  no_grant_while_aligning :
  assert property (disable iff (!reset_seen || rst || !armed_q) rx_aligning |-> !grant_want);

  grant_width_held :
  assert property (disable iff (!reset_seen || rst || !armed_q) $past(
      grant_want && !grant_done
  ) && grant_want |-> $stable(
      grant_arg
  ));

  rx_switch_when_armed :
  assert property (disable iff (!reset_seen || rst || !armed_q) rx_switch |-> rx_switch_arm || $past(
      rx_switch_arm
  ));

endmodule

bind jj_width_ctl jj_width_ctl_chk #(
    .LANES(LANES)
) u_jj_width_ctl_chk (
    .clk          (clk),
    .rst          (rst),
    .auto_width   (auto_width),
    .tx_keep      (tx_keep),
    .rx_keep      (rx_keep),
    .tx_width     (tx_width),
    .tx_width_next(tx_width_next),
    .tx_switch_arm(tx_switch_arm),
    .tx_switch    (tx_switch),
    .sequence_end (sequence_end),
    .tx_lanes_off (tx_lanes_off),
    .tx_returning (tx_returning),
    .tx_trained   (tx_trained),
    .rx_width     (rx_width),
    .rx_width_next(rx_width_next),
    .rx_switch_arm(rx_switch_arm),
    .rx_switch    (rx_switch),
    .tx_busy      (tx_busy),
    .grant_late   (grant_late),
    .tx_new       (tx_new),
    .target       (target),
    .request_want (request_want),
    .request_done (request_done),
    .grant_want   (grant_want),
    .grant_arg    (grant_arg),
    .grant_done   (grant_done),
    .rx_aligning  (rx_state == RX_ALIGN)
);
