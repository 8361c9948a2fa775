// ============================================================================
// jj_rx_check_tb.sv : RX checker and reorder buffer with flat ports
// ============================================================================

module jj_rx_check_tb
  import jj_pkg::*;
#(
    parameter  int unsigned DEPTH      = 256,
    parameter  int unsigned TIMER_BITS = 16,
    localparam int unsigned HALF_ROWS  = DEPTH / 2,
    localparam int unsigned BANK_WORDS = (HALF_ROWS < BANK_ROWS) ? HALF_ROWS : BANK_ROWS,
    localparam int unsigned BANKS      = 2 * (HALF_ROWS / BANK_WORDS)
) (
    input logic clk,
    input logic rst,
    input logic link_down,
    input logic sleep_all,

    input logic [TIMER_BITS-1:0] hole_timeout,
    input logic [TIMER_BITS-1:0] go_back_timeout,

    // Decoded flits
    input logic        dec_valid,
    input flit_t       dec_flit,
    input logic        dec_null_flit,
    input logic  [1:0] dec_corrected,
    input logic        dec_uncorrectable,

    // Trusted headers
    output logic peer_valid,
    output hdr_t peer_hdr,

    // Retry requests and ACK
    output logic req_valid,
    output logic req_go_back,
    output seq_t req_seq,
    input  logic req_ready,
    output seq_t ack,

    // Released payloads
    output logic     out_valid,
    input  logic     out_ready,
    output payload_t out_payload,

    // Enables and events
    output logic [      2:0] crc_stage_en,
    output logic             crc_fail,
    output logic             duplicate,
    output logic             go_back,
    output logic             window_error,
    output seq_t             high_seq,
    output logic             busy,
    output logic             overflow,
    output logic [BANKS-1:0] bank_en,
    output logic [BANKS-1:0] bank_sleep
);

  jj_dec_flit_if dec ();
  jj_peer_if peer ();
  jj_rob_if rob ();
  jj_local_if local_if ();
  jj_payload_if release_if ();

  assign dec.valid          = dec_valid;
  assign dec.flit           = dec_flit;
  assign dec.null_flit      = dec_null_flit;
  assign dec.corrected      = dec_corrected;
  assign dec.uncorrectable  = dec_uncorrectable;
  assign dec.crc_take       = dec_valid && !dec_null_flit && !dec_uncorrectable;

  assign peer_valid         = peer.valid;
  assign peer_hdr           = peer.hdr;

  assign req_valid          = local_if.req_valid;
  assign req_go_back        = local_if.req_go_back;
  assign req_seq            = local_if.req_seq;
  assign local_if.req_ready = req_ready;
  assign ack                = local_if.ack;

  assign out_valid          = release_if.valid;
  assign out_payload        = release_if.payload;
  assign release_if.ready   = out_ready;

  assign overflow           = rob.overflow;

  jj_rx_check #(
      .DEPTH     (DEPTH),
      .TIMER_BITS(TIMER_BITS)
  ) u_rx_check (
      .clk            (clk),
      .rst            (rst),
      .scan_en        (1'b0),
      .link_down      (link_down),
      .hole_timeout   (hole_timeout),
      .go_back_timeout(go_back_timeout),
      .dec            (dec),
      .peer           (peer),
      .rob            (rob),
      .request        (local_if),
      .crc_stage_en   (crc_stage_en),
      .crc_fail       (crc_fail),
      .duplicate      (duplicate),
      .go_back        (go_back),
      .window_error   (window_error),
      .high_seq       (high_seq),
      .busy           (busy)
  );

  // Bank sleep is internal to the reorder buffer
  assign bank_sleep = u_reorder_buf.bank_sleep;

  jj_reorder_buf #(
      .DEPTH(DEPTH)
  ) u_reorder_buf (
      .clk      (clk),
      .rst      (rst),
      .scan_en  (1'b0),
      .link_down(link_down),
      .sleep_all(sleep_all),
      .store    (rob),
      .status   (local_if),
      .stream   (release_if),
      .bank_en  (bank_en)
  );

endmodule
