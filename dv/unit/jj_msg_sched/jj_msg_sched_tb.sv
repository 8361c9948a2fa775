// ============================================================================
// jj_msg_sched_tb.sv : Flat-port testbench top for jj_msg_sched
// ============================================================================

module jj_msg_sched_tb
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input logic clk,
    input logic rst,
    input logic credit_burst,
    input logic switch_arm,

    input  logic take,
    input  logic data,
    input  logic aligned,
    output seq_t stamp_ack,
    output msg_t stamp_msg,
    output logic switch_flit,

    input  seq_t ack,
    input  logic req_valid,
    input  logic req_go_back,
    input  seq_t req_seq,
    output logic req_ready,

    input  logic [CLASSES-1:0][CREDIT_VALUE_BITS-1:0] credit_value,
    input  logic [CLASSES-1:0]                        credit_changed,
    output logic [CLASSES-1:0]                        credit_sent,

    input  logic                     ctl_valid,
    input  logic [CTL_TYPE_BITS-1:0] ctl_type,
    input  logic [ CTL_ARG_BITS-1:0] ctl_arg,
    input  logic                     ctl_again,
    output logic                     ctl_ready
);

  jj_stamp_if stamp_port ();
  jj_local_if local_port ();
  jj_credit_ret_if #(.CLASSES(CLASSES)) credit_port ();
  jj_ctl_msg_if ctl_port ();

  assign stamp_port.take        = take;
  assign stamp_port.data        = data;
  assign stamp_port.aligned     = aligned;
  assign stamp_ack              = stamp_port.ack;
  assign stamp_msg              = stamp_port.msg;
  assign switch_flit            = stamp_port.switch_flit;

  assign local_port.ack         = ack;
  assign local_port.req_valid   = req_valid;
  assign local_port.req_go_back = req_go_back;
  assign local_port.req_seq     = req_seq;
  assign req_ready              = local_port.req_ready;

  assign credit_port.value      = credit_value;
  assign credit_port.changed    = credit_changed;
  assign credit_sent            = credit_port.sent;

  assign ctl_port.req_valid     = ctl_valid;
  assign ctl_port.req_type      = ctl_type_e'(ctl_type);
  assign ctl_port.req_arg       = ctl_arg;
  assign ctl_port.req_again     = ctl_again;
  assign ctl_ready              = ctl_port.req_ready;

  jj_msg_sched #(
      .CLASSES(CLASSES)
  ) u_jj_msg_sched (
      .clk         (clk),
      .rst         (rst),
      .credit_burst(credit_burst),
      .switch_arm  (switch_arm),
      .stamp       (stamp_port.sched),
      .rx_local    (local_port.sched),
      .credit      (credit_port.sched),
      .ctl         (ctl_port.sched)
  );

endmodule
