// ============================================================================
// jj_credit_mgr_flat.sv : Flat-port synthesis wrapper of the credit manager
// ============================================================================

module jj_credit_mgr_flat
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input  logic                                clk,
    input  logic                                rst,
    input  logic                                link_down,
    input  logic [CLASSES-1:0][CREDIT_BITS-1:0] adv_credits,
    input  logic [CLASSES-1:0][            8:0] rx_delivered,
    input  logic [CLASSES-1:0][            6:0] rx_release,
    output logic [CLASSES-1:0][  CREDIT_BITS:0] held_count,
    output logic                                peer_heard,
    output logic                                return_pending,
    output logic                                return_error,
    output logic                                release_error,
    output logic                                overrun_error,

    // Credit interface
    output logic [CLASSES-1:0][CREDIT_BITS-1:0] credit_avail,
    input logic [CLASSES-1:0][8:0] credit_consume,

    // Ret interface
    output logic [CLASSES-1:0][CREDIT_VALUE_BITS-1:0] ret_value,
    output logic [CLASSES-1:0] ret_changed,
    input logic [CLASSES-1:0] ret_sent,

    // Peer interface
    input logic peer_valid,
    input hdr_t peer_hdr
);

  jj_credit_if #(.CLASSES(CLASSES)) credit ();
  assign credit_avail   = credit.avail;
  assign credit.consume = credit_consume;

  jj_credit_ret_if #(.CLASSES(CLASSES)) ret ();
  assign ret_value = ret.value;
  assign ret_changed = ret.changed;
  assign ret.sent = ret_sent;

  jj_peer_if peer ();
  assign peer.valid = peer_valid;
  assign peer.hdr   = peer_hdr;

  jj_credit_mgr #(
      .CLASSES(CLASSES)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .link_down(link_down),
      .adv_credits(adv_credits),
      .credit(credit.mgr),
      .ret(ret.mgr),
      .peer(peer.dst),
      .rx_delivered(rx_delivered),
      .rx_release(rx_release),
      .held_count(held_count),
      .peer_heard(peer_heard),
      .return_pending(return_pending),
      .return_error(return_error),
      .release_error(release_error),
      .overrun_error(overrun_error)
  );

endmodule
