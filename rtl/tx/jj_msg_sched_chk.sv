// ============================================================================
// jj_msg_sched_chk.sv : Message scheduler assertions
// ============================================================================

module jj_msg_sched_chk
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES    = 4,
    parameter int unsigned COUNT_BITS = 5
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  credit_burst,
    input logic                  switch_arm,
    input logic                  take,
    input logic                  aligned,
    input logic                  switch_flit,
    input seq_t                  stamp_ack,
    input msg_t                  stamp_msg,
    input logic                  req_valid,
    input logic                  req_go_back,
    input seq_t                  req_seq,
    input logic                  req_ready,
    input logic                  ctl_valid,
    input logic [           3:0] ctl_type,
    input logic [           4:0] ctl_arg,
    input logic                  ctl_ready,
    input logic [   CLASSES-1:0] credit_sent,
    input logic [COUNT_BITS-1:0] count
);

  localparam int unsigned ROTATION = 16;
  localparam int unsigned GAP_BITS = 5;
  localparam int unsigned BURST_BITS = 3;

  logic                                 armed_q;
  logic                                 counted_take;
  logic [MAX_CLASSES-1:0]               stamped;
  logic [    CLASSES-1:0][GAP_BITS-1:0] gap_q;
  logic [ BURST_BITS-1:0]               burst_left_q;
  logic [MAX_CLASSES-1:0]               burst_seen_q;
  logic                                 switched_q;
  logic                                 count_retry_q;

  always_ff @(posedge clk) begin
    armed_q <= !rst;
  end

  // ==========================================================================
  // Stamped credit history
  // ==========================================================================
  // Gaps count headers outside a countdown since each class was last
  // stamped, taken from the stamped MSG alone.

  assign counted_take = take && count == '0;

  always_comb begin
    stamped = '0;
    if (take && msg_is_credit(stamp_msg)) begin
      stamped[msg_credit_class(stamp_msg)] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      gap_q        <= '0;
      burst_left_q <= '0;
      burst_seen_q <= '0;
    end else begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        if (counted_take && stamped[cls]) begin
          gap_q[cls] <= '0;
        end else if (counted_take && gap_q[cls] != '1) begin
          gap_q[cls] <= gap_q[cls] + GAP_BITS'(1);
        end
      end
      if (credit_burst) begin
        burst_left_q <= BURST_BITS'(CLASSES);
        burst_seen_q <= '0;
      end else if (take && burst_left_q != '0) begin
        burst_left_q <= burst_left_q - BURST_BITS'(1);
        burst_seen_q <= burst_seen_q | stamped;
      end
    end
  end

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

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  no_transfer_in_reset :
  assert property (rst |-> !req_ready && !ctl_ready && credit_sent == '0);

  stamp_known :
  assert property (disable iff (!reset_seen || rst) !$isunknown(
      {stamp_ack, stamp_msg, req_ready, ctl_ready}
  ));

  retry_ready_with_valid :
  assert property (disable iff (!reset_seen || rst) req_ready |-> req_valid);

  control_ready_with_valid :
  assert property (disable iff (!reset_seen || rst) ctl_ready |-> ctl_valid);

  retry_request_held :
  assert property (disable iff (!reset_seen || rst) armed_q && $past(
      req_valid && !req_ready
  ) |-> req_valid && $stable(
      {req_go_back, req_seq}
  ));

  control_request_held :
  assert property (disable iff (!reset_seen || rst) armed_q && $past(
      ctl_valid && !ctl_ready
  ) |-> ctl_valid && $stable(
      {ctl_type, ctl_arg}
  ));

  credit_sent_on_take :
  assert property (disable iff (!reset_seen || rst) credit_sent != '0 |-> take && $onehot(
      credit_sent
  ));

  // ==========================================================================
  // Credit rotation and burst
  // ==========================================================================

  credit_class_valid :
  assert property (disable iff (!reset_seen || rst) take && msg_is_credit(
      stamp_msg
  ) |-> 3'(msg_credit_class(
      stamp_msg
  )) < 3'(CLASSES));

  for (genvar cls = 0; cls < CLASSES; cls++) begin : g_rotation
    rotation_bound :
    assert property (disable iff (!reset_seen || rst) counted_take && gap_q[cls] == GAP_BITS'(ROTATION - 1) |->
        stamped[cls]);
  end

  burst_every_class :
  assert property (disable iff (!reset_seen || rst) counted_take && burst_left_q != '0 |-> msg_is_credit(
      stamp_msg
  ) && (stamped & burst_seen_q) == '0);

  // ==========================================================================
  // Width switch countdown
  // ==========================================================================
  // Every countdown header holds the current count, or the one RETRY that
  // may replace it, and the count steps down on each take while armed.

  always_ff @(posedge clk) begin
    if (rst || !switch_arm) begin
      switched_q    <= 1'b0;
      count_retry_q <= 1'b0;
    end else begin
      if (switch_flit && take) begin
        switched_q <= 1'b1;
      end
      if (count == '0) begin
        count_retry_q <= 1'b0;
      end else if (take && msg_is_retry(stamp_msg)) begin
        count_retry_q <= 1'b1;
      end
    end
  end

  no_switch_request :
  assert property (disable iff (!reset_seen || rst) ctl_valid |-> ctl_type != 4'(CTL_WIDTH_SWITCH));

  countdown_header :
  assert property (disable iff (!reset_seen || rst) count != '0 |-> stamp_msg == msg_control(
      CTL_WIDTH_SWITCH, count
  ) || msg_is_retry(
      stamp_msg
  ));

  countdown_start_aligned :
  assert property (disable iff (!reset_seen || rst) armed_q && $past(
      count == '0
  ) && count != '0 |-> count == COUNT_BITS'(SWITCH_COUNT_START) && $past(
      switch_arm && take && aligned && !switch_flit
  ));

  countdown_steps :
  assert property (disable iff (!reset_seen || rst) armed_q && $past(
      switch_arm && count != '0 && take
  ) |-> count == $past(
      count
  ) - COUNT_BITS'(1));

  countdown_holds :
  assert property (disable iff (!reset_seen || rst) armed_q && $past(
      switch_arm && count != '0 && !take
  ) |-> count == $past(
      count
  ));

  countdown_abandoned :
  assert property (disable iff (!reset_seen || rst) armed_q && $past(
      !switch_arm
  ) |-> count == '0 && !switch_flit);

  // The take after count 1 is the switch flit, and one change has one
  countdown_completes :
  assert property (disable iff (!reset_seen || rst) armed_q && $past(
      switch_arm && take && count == COUNT_BITS'(1)
  ) |-> switch_flit);

  switch_flit_after_countdown :
  assert property (disable iff (!reset_seen || rst) armed_q && !$past(
      switch_flit
  ) && switch_flit |-> $past(
      take && count == COUNT_BITS'(1)
  ));

  switch_flit_held :
  assert property (disable iff (!reset_seen || rst) armed_q && $past(
      switch_arm && switch_flit && !take
  ) |-> switch_flit);

  switch_flit_once :
  assert property (disable iff (!reset_seen || rst) armed_q && $past(
      switch_flit && take
  ) |-> !switch_flit);

  one_countdown_per_arm :
  assert property (disable iff (!reset_seen || rst) switched_q |-> count == '0 && !switch_flit);

  one_retry_in_countdown :
  assert property (disable iff (!reset_seen || rst) take && count != '0 && msg_is_retry(
      stamp_msg
  ) |-> !count_retry_q);

endmodule

bind jj_msg_sched jj_msg_sched_chk #(
    .CLASSES   (CLASSES),
    .COUNT_BITS(COUNT_BITS)
) u_jj_msg_sched_chk (
    .clk         (clk),
    .rst         (rst),
    .credit_burst(credit_burst),
    .switch_arm  (switch_arm),
    .take        (stamp.take),
    .aligned     (stamp.aligned),
    .switch_flit (stamp.switch_flit),
    .stamp_ack   (stamp.ack),
    .stamp_msg   (stamp.msg),
    .req_valid   (rx_local.req_valid),
    .req_go_back (rx_local.req_go_back),
    .req_seq     (rx_local.req_seq),
    .req_ready   (rx_local.req_ready),
    .ctl_valid   (ctl.req_valid),
    .ctl_type    (ctl.req_type),
    .ctl_arg     (ctl.req_arg),
    .ctl_ready   (ctl.req_ready),
    .credit_sent (credit.sent),
    .count       (count_q)
);
