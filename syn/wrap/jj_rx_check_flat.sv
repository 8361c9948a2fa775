// ============================================================================
// jj_rx_check_flat.sv : Flat-port synthesis wrapper of the RX checker
// ============================================================================

module jj_rx_check_flat
  import jj_pkg::*;
#(
    parameter int unsigned DEPTH      = 256,
    parameter int unsigned TIMER_BITS = 16
) (
    input  logic                  clk,
    input  logic                  rst,
    input  logic                  link_down,
    input  logic [TIMER_BITS-1:0] hole_timeout,
    input  logic [TIMER_BITS-1:0] go_back_timeout,
    output logic [           2:0] crc_stage_en,
    output logic                  crc_fail,
    output logic                  duplicate,
    output logic                  go_back,
    output logic                  window_error,
    output seq_t                  high_seq,
    output logic                  busy,

    // Dec interface
    input logic dec_valid,
    input flit_t dec_flit,
    input logic dec_null_flit,
    input logic [1:0] dec_corrected,
    input logic dec_uncorrectable,
    input logic dec_crc_take,

    // Peer interface
    output logic peer_valid,
    output hdr_t peer_hdr,

    // Rob interface
    output logic rob_wr_valid,
    output seq_t rob_wr_seq,
    output payload_t rob_wr_payload,
    output logic rob_next_valid,
    output seq_t rob_next_seq,
    input seq_t rob_rel_seq,
    input logic rob_overflow,

    // Request interface
    output logic request_req_valid,
    output logic request_req_go_back,
    output seq_t request_req_seq,
    input  logic request_req_ready
);

  jj_dec_flit_if dec ();
  assign dec.valid = dec_valid;
  assign dec.flit = dec_flit;
  assign dec.null_flit = dec_null_flit;
  assign dec.corrected = dec_corrected;
  assign dec.uncorrectable = dec_uncorrectable;
  assign dec.crc_take = dec_crc_take;

  jj_peer_if peer ();
  assign peer_valid = peer.valid;
  assign peer_hdr   = peer.hdr;

  jj_rob_if rob ();
  assign rob_wr_valid = rob.wr_valid;
  assign rob_wr_seq = rob.wr_seq;
  assign rob_wr_payload = rob.wr_payload;
  assign rob_next_valid = rob.next_valid;
  assign rob_next_seq = rob.next_seq;
  assign rob.rel_seq = rob_rel_seq;
  assign rob.overflow = rob_overflow;

  jj_local_if request ();
  assign request_req_valid = request.req_valid;
  assign request_req_go_back = request.req_go_back;
  assign request_req_seq = request.req_seq;
  assign request.req_ready = request_req_ready;

  jj_rx_check #(
      .DEPTH(DEPTH),
      .TIMER_BITS(TIMER_BITS)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .link_down(link_down),
      .hole_timeout(hole_timeout),
      .go_back_timeout(go_back_timeout),
      .dec(dec.dst),
      .peer(peer.src),
      .rob(rob.check),
      .request(request.check),
      .crc_stage_en(crc_stage_en),
      .crc_fail(crc_fail),
      .duplicate(duplicate),
      .go_back(go_back),
      .window_error(window_error),
      .high_seq(high_seq),
      .busy(busy)
  );

endmodule
