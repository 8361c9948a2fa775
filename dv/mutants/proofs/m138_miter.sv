// ============================================================================
// m138_miter.sv : Retry controller against mutant M138 from reset
// ============================================================================

module m138_miter
  import jj_pkg::*;
#(
    parameter  int unsigned DEPTH = 256,
    localparam int unsigned BANKS = DEPTH / BANK_ROWS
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

  // Compared below while the bank is enabled, so left out of pairs.svh
  localparam string UNPAIRED = "bank_addr";

  always_ff @(posedge clk) begin
    started <= 1'b1;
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
  // comparison because each copy starts from its own arbitrary state. The row
  // of a bank is compared only while the bank is enabled, because the RAM
  // wrapper reads it only then (task sram of the proof).

  always_comb begin
    if (!started) begin
      assume (rst);
    end
    for (int b = 0; b < BANKS; b++) begin
      if (started && u_clean.bank_en[b]) begin
        assert (u_clean.bank_addr[b] == u_mutant.bank_addr[b]);
      end
    end
  end

  `include "pairs.svh"

endmodule
