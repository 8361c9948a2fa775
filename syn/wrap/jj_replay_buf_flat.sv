// ============================================================================
// jj_replay_buf_flat.sv : Flat-port synthesis wrapper of the replay buffer
// ============================================================================

module jj_replay_buf_flat
  import jj_pkg::*;
#(
    parameter  int unsigned DEPTH    = 256,
    localparam int unsigned BANKS    = DEPTH / BANK_ROWS,
    localparam int unsigned ROW_BITS = $clog2(BANK_ROWS)
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    link_down,
    input  logic                    retrain,
    input  depth_code_e             peer_depth,
    input  logic                    hold_new,
    input  logic                    sleep_all,
    output logic        [BANKS-1:0] bank_en,
    output logic        [BANKS-1:0] bank_sleep,
    output seq_t                    next_seq,
    output seq_t                    oldest_seq,
    output logic                    window_full,
    output logic                    empty,
    output logic                    replay_event,
    output logic                    go_back_event,
    output logic                    protocol_event,

    // Peer interface
    input logic peer_valid,
    input hdr_t peer_hdr,

    // Replay interface
    output logic replay_new_ok,
    output seq_t replay_new_seq,
    input logic replay_new_take,
    input payload_t replay_new_payload,
    output logic replay_rep_valid,
    output seq_t replay_rep_seq,
    output payload_t replay_rep_payload,
    input logic replay_rep_take
);

  jj_peer_if peer ();
  assign peer.valid = peer_valid;
  assign peer.hdr   = peer_hdr;

  jj_replay_if replay ();
  assign replay_new_ok = replay.new_ok;
  assign replay_new_seq = replay.new_seq;
  assign replay.new_take = replay_new_take;
  assign replay.new_payload = replay_new_payload;
  assign replay_rep_valid = replay.rep_valid;
  assign replay_rep_seq = replay.rep_seq;
  assign replay_rep_payload = replay.rep_payload;
  assign replay.rep_take = replay_rep_take;

  jj_replay_buf #(
      .DEPTH(DEPTH)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .link_down(link_down),
      .retrain(retrain),
      .peer_depth(peer_depth),
      .hold_new(hold_new),
      .sleep_all(sleep_all),
      .peer(peer.dst),
      .replay(replay.buffer),
      .bank_en(bank_en),
      .bank_sleep(bank_sleep),
      .next_seq(next_seq),
      .oldest_seq(oldest_seq),
      .window_full(window_full),
      .empty(empty),
      .replay_event(replay_event),
      .go_back_event(go_back_event),
      .protocol_event(protocol_event)
  );

endmodule
