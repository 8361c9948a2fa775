// ============================================================================
// jj_msg_sched_flat.sv : Flat-port synthesis wrapper of the message scheduler
// ============================================================================

module jj_msg_sched_flat
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input logic clk,
    input logic rst,
    input logic credit_burst,
    input logic switch_arm,

    // Stamp interface
    input  logic stamp_take,
    input  logic stamp_data,
    input  logic stamp_aligned,
    output seq_t stamp_ack,
    output msg_t stamp_msg,
    output logic stamp_switch_flit,

    // Rx_local interface
    input  seq_t rx_local_ack,
    input  logic rx_local_req_valid,
    input  logic rx_local_req_go_back,
    input  seq_t rx_local_req_seq,
    output logic rx_local_req_ready,

    // Credit interface
    input logic [CLASSES-1:0][CREDIT_VALUE_BITS-1:0] credit_value,
    input logic [CLASSES-1:0] credit_changed,
    output logic [CLASSES-1:0] credit_sent,

    // Ctl interface
    input logic ctl_req_valid,
    input ctl_type_e ctl_req_type,
    input logic [CTL_ARG_BITS-1:0] ctl_req_arg,
    output logic ctl_req_ready
);

  jj_stamp_if stamp ();
  assign stamp.take = stamp_take;
  assign stamp.data = stamp_data;
  assign stamp.aligned = stamp_aligned;
  assign stamp_ack = stamp.ack;
  assign stamp_msg = stamp.msg;
  assign stamp_switch_flit = stamp.switch_flit;

  jj_local_if rx_local ();
  assign rx_local.ack = rx_local_ack;
  assign rx_local.req_valid = rx_local_req_valid;
  assign rx_local.req_go_back = rx_local_req_go_back;
  assign rx_local.req_seq = rx_local_req_seq;
  assign rx_local_req_ready = rx_local.req_ready;

  jj_credit_ret_if #(.CLASSES(CLASSES)) credit ();
  assign credit.value = credit_value;
  assign credit.changed = credit_changed;
  assign credit_sent = credit.sent;

  jj_ctl_msg_if ctl ();
  assign ctl.req_valid = ctl_req_valid;
  assign ctl.req_type  = ctl_req_type;
  assign ctl.req_arg   = ctl_req_arg;
  assign ctl_req_ready = ctl.req_ready;

  jj_msg_sched #(
      .CLASSES(CLASSES)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .credit_burst(credit_burst),
      .switch_arm(switch_arm),
      .stamp(stamp.sched),
      .rx_local(rx_local.sched),
      .credit(credit.sched),
      .ctl(ctl.sched)
  );

endmodule
