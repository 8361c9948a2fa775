// ============================================================================
// m110_sched.sv : Message scheduler reads req_type only with req_valid
// ============================================================================

module m110_sched
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input logic                                                clk,
    input logic                                                rst,
    input logic                                                credit_burst,
    input logic                                                switch_arm,
    input logic                                                take,
    input logic                                                data,
    input logic                                                aligned,
    input seq_t                                                ack,
    input logic                                                retry_valid,
    input logic                                                retry_go_back,
    input seq_t                                                retry_seq,
    input logic      [     CLASSES-1:0][CREDIT_VALUE_BITS-1:0] credit_value,
    input logic      [     CLASSES-1:0]                        credit_changed,
    input logic                                                req_valid,
    input ctl_type_e                                           clean_type,
    input ctl_type_e                                           mutant_type,
    input logic      [CTL_ARG_BITS-1:0]                        req_arg,
    input logic                                                req_again
);

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // ==========================================================================
  // Both copies
  // ==========================================================================
  // Two copies of the clean scheduler, fed by the request type of the clean
  // and of the mutated arbiter.

  jj_stamp_if stamp_clean ();
  jj_stamp_if stamp_mutant ();
  jj_local_if local_clean ();
  jj_local_if local_mutant ();
  jj_credit_ret_if #(.CLASSES(CLASSES)) credit_clean ();
  jj_credit_ret_if #(.CLASSES(CLASSES)) credit_mutant ();
  jj_ctl_msg_if ctl_clean ();
  jj_ctl_msg_if ctl_mutant ();

  assign stamp_clean.take         = take;
  assign stamp_clean.data         = data;
  assign stamp_clean.aligned      = aligned;
  assign local_clean.ack          = ack;
  assign local_clean.req_valid    = retry_valid;
  assign local_clean.req_go_back  = retry_go_back;
  assign local_clean.req_seq      = retry_seq;
  assign credit_clean.value       = credit_value;
  assign credit_clean.changed     = credit_changed;
  assign ctl_clean.req_valid      = req_valid;
  assign ctl_clean.req_type       = clean_type;
  assign ctl_clean.req_arg        = req_arg;
  assign ctl_clean.req_again      = req_again;

  assign stamp_mutant.take        = take;
  assign stamp_mutant.data        = data;
  assign stamp_mutant.aligned     = aligned;
  assign local_mutant.ack         = ack;
  assign local_mutant.req_valid   = retry_valid;
  assign local_mutant.req_go_back = retry_go_back;
  assign local_mutant.req_seq     = retry_seq;
  assign credit_mutant.value      = credit_value;
  assign credit_mutant.changed    = credit_changed;
  assign ctl_mutant.req_valid     = req_valid;
  assign ctl_mutant.req_type      = mutant_type;
  assign ctl_mutant.req_arg       = req_arg;
  assign ctl_mutant.req_again     = req_again;

  jj_msg_sched #(
      .CLASSES(CLASSES)
  ) u_clean (
      .clk         (clk),
      .rst         (rst),
      .credit_burst(credit_burst),
      .switch_arm  (switch_arm),
      .stamp       (stamp_clean.sched),
      .rx_local    (local_clean.sched),
      .credit      (credit_clean.sched),
      .ctl         (ctl_clean.sched)
  );

  jj_msg_sched #(
      .CLASSES(CLASSES)
  ) u_mutant (
      .clk         (clk),
      .rst         (rst),
      .credit_burst(credit_burst),
      .switch_arm  (switch_arm),
      .stamp       (stamp_mutant.sched),
      .rx_local    (local_mutant.sched),
      .credit      (credit_mutant.sched),
      .ctl         (ctl_mutant.sched)
  );

  // ==========================================================================
  // Environment and comparison
  // ==========================================================================
  // The power manager miter proves the two types equal while req_valid is
  // high. Every output and register of the two copies must then be equal.

  always_comb begin
    if (!started) begin
      assume (rst);
    end
    if (req_valid) begin
      assume (clean_type == mutant_type);
    end
  end

  `include "pairs.svh"

endmodule
