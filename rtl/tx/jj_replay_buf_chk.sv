// ============================================================================
// jj_replay_buf_chk.sv : Replay port handshake and bank assertions
// ============================================================================

module jj_replay_buf_chk
  import jj_pkg::*;
#(
    parameter int unsigned BANKS = 4
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 link_down,
    input logic                 new_ok,
    input logic                 new_take,
    input logic                 rep_valid,
    input logic                 rep_take,
    input seq_t                 rep_seq,
    input payload_t             rep_payload,
    input logic     [BANKS-1:0] bank_en,
    input logic     [BANKS-1:0] bank_sleep
);

  default clocking @(posedge clk);
  endclocking

  // Armed by the first reset, because flops start from random values
  /* verilator lint_off PROCASSINIT */ logic reset_seen = 1'b0;  // Checker flag, never synthesized
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // Builder port
  // ==========================================================================

  new_ok_in_reset :
  assert property (rst |-> !new_ok && !rep_valid);

  new_take_with_ok :
  assert property (disable iff (!reset_seen || rst) new_take |-> new_ok);

  rep_take_with_valid :
  assert property (disable iff (!reset_seen || rst) rep_take |-> rep_valid);

  // The payload comes straight from a bank read port, so a stray access or
  // a sleep of that bank shows up here as a changed payload
  rep_payload_held :
  assert property (disable iff (!reset_seen || rst)
      rep_valid && !rep_take |=> rst || link_down ||
      (rep_valid && $stable(
      rep_seq
  ) && $stable(
      rep_payload
  )));

  // ==========================================================================
  // Banks
  // ==========================================================================

  access_awake :
  assert property (disable iff (!reset_seen || rst) (bank_en & bank_sleep) == '0);

  two_accesses_at_most :
  assert property (disable iff (!reset_seen || rst) $countones(bank_en) <= 2);

endmodule

bind jj_replay_buf jj_replay_buf_chk #(
    .BANKS(BANKS)
) u_jj_replay_buf_chk (
    .clk        (clk),
    .rst        (rst),
    .link_down  (link_down),
    .new_ok     (replay.new_ok),
    .new_take   (replay.new_take),
    .rep_valid  (replay.rep_valid),
    .rep_take   (replay.rep_take),
    .rep_seq    (replay.rep_seq),
    .rep_payload(replay.rep_payload),
    .bank_en    (bank_access),
    .bank_sleep (bank_sleep)
);
