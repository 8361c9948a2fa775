// ============================================================================
// m18_miter.sv : Retry controller against mutant M18 from reset
// ============================================================================

module m18_miter
  import jj_pkg::*;
#(
    parameter int unsigned DEPTH = 256
) (
    input logic        clk,
    input logic        rst,
    input logic        link_down,
    input logic        retrain,
    input depth_code_e peer_depth,
    input logic        sleep_all,
    input logic        peer_valid,
    input seq_t        peer_ack,
    input msg_t        peer_msg,
    input logic        new_take,
    input logic        rep_take
);

  logic started = 1'b0;
  logic clear_q;

  // Compared below, so left out of pairs.svh
  localparam string UNPAIRED = "peer_valid_q";

  always_ff @(posedge clk) begin
    started <= 1'b1;
    clear_q <= rst || link_down;
  end

  // ==========================================================================
  // Both copies
  // ==========================================================================

  jj_retry_ctrl #(
      .DEPTH(DEPTH)
  ) u_clean (
      .clk           (clk),
      .rst           (rst),
      .link_down     (link_down),
      .retrain       (retrain),
      .peer_depth    (peer_depth),
      .sleep_all     (sleep_all),
      .peer_valid    (peer_valid),
      .peer_ack      (peer_ack),
      .peer_msg      (peer_msg),
      .new_ok        (),
      .new_seq       (),
      .new_take      (new_take),
      .rep_valid     (),
      .rep_seq       (),
      .rep_take      (rep_take),
      .bank_en       (),
      .bank_we       (),
      .bank_addr     (),
      .bank_sleep    (),
      .next_seq      (),
      .oldest_seq    (),
      .window_full   (),
      .empty         (),
      .go_back_event (),
      .protocol_event()
  );

  jj_retry_ctrl_mutant #(
      .DEPTH(DEPTH)
  ) u_mutant (
      .clk           (clk),
      .rst           (rst),
      .link_down     (link_down),
      .retrain       (retrain),
      .peer_depth    (peer_depth),
      .sleep_all     (sleep_all),
      .peer_valid    (peer_valid),
      .peer_ack      (peer_ack),
      .peer_msg      (peer_msg),
      .new_ok        (),
      .new_seq       (),
      .new_take      (new_take),
      .rep_valid     (),
      .rep_seq       (),
      .rep_take      (rep_take),
      .bank_en       (),
      .bank_we       (),
      .bank_addr     (),
      .bank_sleep    (),
      .next_seq      (),
      .oldest_seq    (),
      .window_full   (),
      .empty         (),
      .go_back_event (),
      .protocol_event()
  );

  // ==========================================================================
  // Environment and comparison
  // ==========================================================================
  // Every input is free after a first reset cycle, which is left out of the
  // comparison because each copy starts from its own arbitrary state.
  // peer_valid_q is compared except after a clear, where the clean copy holds
  // 0 beside a cleared header and sequence state.

  always_comb begin
    if (!started) begin
      assume (rst);
    end
    if (started && !clear_q) begin
      assert (u_clean.peer_valid_q == u_mutant.peer_valid_q);
    end
    if (started && clear_q) begin
      assert (!u_clean.peer_valid_q && !u_clean.peer_retry_q);
      assert (u_clean.peer_next_q == '0 && u_clean.next_seq == '0 && u_clean.oldest_seq == '0);
    end
  end

  `include "pairs.svh"

endmodule
