// ============================================================================
// tb_jj_credit_mgr.sv : Flat-port harness for the credit manager tests
// ============================================================================

module tb_jj_credit_mgr
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input  logic                                 clk,
    input  logic                                 rst,
    input  logic                                 link_down,
    input  logic [      CLASSES*CREDIT_BITS-1:0] adv_credits,
    input  logic [                CLASSES*9-1:0] consume,
    output logic [      CLASSES*CREDIT_BITS-1:0] avail,
    output logic [CLASSES*CREDIT_VALUE_BITS-1:0] ret_value,
    output logic [                  CLASSES-1:0] ret_changed,
    input  logic [                  CLASSES-1:0] ret_sent,
    input  logic                                 peer_valid,
    input  logic [                 HDR_BITS-1:0] peer_hdr,
    input  logic [                CLASSES*9-1:0] rx_delivered,
    input  logic [                CLASSES*7-1:0] rx_release,
    output logic [  CLASSES*(CREDIT_BITS+1)-1:0] held_count,
    output logic                                 peer_heard,
    output logic                                 return_pending,
    output logic                                 return_error,
    output logic                                 release_error,
    output logic                                 overrun_error
);

  jj_credit_if #(.CLASSES(CLASSES)) credit ();
  jj_credit_ret_if #(.CLASSES(CLASSES)) ret ();
  jj_peer_if peer ();

  assign credit.consume = consume;
  assign avail          = credit.avail;
  assign ret_value      = ret.value;
  assign ret_changed    = ret.changed;
  assign ret.sent       = ret_sent;
  assign peer.valid     = peer_valid;
  assign peer.hdr       = peer_hdr;

  jj_credit_mgr #(
      .CLASSES(CLASSES)
  ) u_jj_credit_mgr (
      .clk           (clk),
      .rst           (rst),
      .link_down     (link_down),
      .adv_credits   (adv_credits),
      .credit        (credit.mgr),
      .ret           (ret.mgr),
      .peer          (peer.dst),
      .rx_delivered  (rx_delivered),
      .rx_release    (rx_release),
      .held_count    (held_count),
      .peer_heard    (peer_heard),
      .return_pending(return_pending),
      .return_error  (return_error),
      .release_error (release_error),
      .overrun_error (overrun_error)
  );

endmodule
