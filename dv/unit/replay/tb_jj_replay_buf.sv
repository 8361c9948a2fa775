// ============================================================================
// tb_jj_replay_buf.sv : Flat-port harness for the replay buffer
// ============================================================================

module tb_jj_replay_buf
  import jj_pkg::*;
#(
    parameter  int unsigned DEPTH = 256,
    localparam int unsigned BANKS = DEPTH / BANK_ROWS
) (
    input  logic                 clk,
    input  logic                 rst,
    input  logic                 link_down,
    input  logic                 retrain,
    input  logic                 sleep_all,
    input  logic     [      1:0] peer_depth,
    input  logic                 peer_valid,
    input  logic     [     31:0] peer_hdr,
    output logic                 new_ok,
    output seq_t                 new_seq,
    input  logic                 new_take,
    input  payload_t             new_payload,
    output logic                 rep_valid,
    output seq_t                 rep_seq,
    output payload_t             rep_payload,
    input  logic                 rep_take,
    output logic     [BANKS-1:0] bank_en,
    output logic     [BANKS-1:0] bank_sleep,
    output seq_t                 next_seq,
    output seq_t                 oldest_seq,
    output logic                 window_full,
    output logic                 empty,
    output logic                 go_back_event,
    output logic                 protocol_event
);

  jj_peer_if peer ();
  jj_replay_if replay ();

  assign peer.valid         = peer_valid;
  assign peer.hdr           = hdr_t'(peer_hdr);
  assign replay.new_take    = new_take;
  assign replay.new_payload = new_payload;
  assign replay.rep_take    = rep_take;
  assign new_ok             = replay.new_ok;
  assign new_seq            = replay.new_seq;
  assign rep_valid          = replay.rep_valid;
  assign rep_seq            = replay.rep_seq;
  assign rep_payload        = replay.rep_payload;

  // Bank sleep is internal to the buffer, and a routed netlist keeps no
  // such name, so the gate-level run does not observe it
`ifdef JJ_GATE
  assign bank_sleep = '0;
`else
  assign bank_sleep = u_replay_buf.bank_sleep;
`endif

  jj_replay_buf #(
      .DEPTH(DEPTH)
  ) u_replay_buf (
      .clk           (clk),
      .rst           (rst),
      .link_down     (link_down),
      .retrain       (retrain),
      .peer_depth    (depth_code_e'(peer_depth)),
      .hold_new      (1'b0),
      .sleep_all     (sleep_all),
      .peer          (peer),
      .replay        (replay),
      .bank_en       (bank_en),
      .next_seq      (next_seq),
      .oldest_seq    (oldest_seq),
      .window_full   (window_full),
      .empty         (empty),
      .go_back_event (go_back_event),
      .protocol_event(protocol_event)
  );

endmodule
