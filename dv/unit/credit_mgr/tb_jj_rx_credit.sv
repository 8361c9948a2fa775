// ============================================================================
// tb_jj_rx_credit.sv : Unpacker and credit manager joined on delivery
// ============================================================================

module tb_jj_rx_credit
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input  logic                                 clk,
    input  logic                                 rst,
    input  logic                                 link_down,
    input  logic [      CLASSES*CREDIT_BITS-1:0] adv_credits,
    input  logic                                 flit_valid,
    output logic                                 flit_ready,
    input  logic [             PAYLOAD_BITS-1:0] flit_payload,
    output logic                                 rx_tvalid,
    input  logic                                 rx_tready,
    output logic [               BEAT_SLOTS-1:0] rx_tsop,
    input  logic [                CLASSES*7-1:0] rx_release,
    output logic [  CLASSES*(CREDIT_BITS+1)-1:0] held_count,
    output logic [CLASSES*CREDIT_VALUE_BITS-1:0] ret_value,
    output logic                                 release_error,
    output logic                                 overrun_error
);

  jj_payload_if flit ();
  jj_credit_if #(.CLASSES(CLASSES)) credit ();
  jj_credit_ret_if #(.CLASSES(CLASSES)) ret ();
  jj_peer_if peer ();

  logic [   CLASSES-1:0][8:0] rx_delivered;
  logic [ BEAT_BITS-1:0]      rx_tdata;
  logic [BEAT_SLOTS-1:0]      rx_tkeep;
  logic [          31:0]      rx_tclass;
  logic                       rx_tabort;
  logic                       desc_error;
  logic                       peer_heard;
  logic                       return_pending;
  logic                       return_error;
  logic                       unused;

  assign flit.valid = flit_valid;
  assign flit.payload = flit_payload;
  assign flit_ready = flit.ready;
  assign credit.consume = '0;
  assign ret.sent = '0;
  assign peer.valid = 1'b0;
  assign peer.hdr = '0;
  assign ret_value = ret.value;
  assign unused = ^{
      rx_tdata,
      rx_tkeep,
      rx_tclass,
      rx_tabort,
      desc_error,
      credit.avail,
      ret.changed,
      peer_heard,
      return_pending,
      return_error
  };

  jj_rx_unpack #(
      .CLASSES(CLASSES)
  ) u_jj_rx_unpack (
      .clk         (clk),
      .rst         (rst),
      .link_down   (link_down),
      .flit        (flit.dst),
      .rx_tdata    (rx_tdata),
      .rx_tkeep    (rx_tkeep),
      .rx_tsop     (rx_tsop),
      .rx_tclass   (rx_tclass),
      .rx_tabort   (rx_tabort),
      .rx_tvalid   (rx_tvalid),
      .rx_tready   (rx_tready),
      .rx_delivered(rx_delivered),
      .desc_error  (desc_error)
  );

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
