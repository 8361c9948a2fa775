// ============================================================================
// jj_replay_buf_chk.sv : Replay port handshake and bank assertions
// ============================================================================

module jj_replay_buf_chk
  import jj_pkg::*;
#(
    parameter  int unsigned DEPTH    = 256,
    parameter  int unsigned BANKS    = 4,
    localparam int unsigned ROW_BITS = $clog2(BANK_ROWS)
) (
    input logic                               clk,
    input logic                               rst,
    input logic                               link_down,
    input logic                               new_ok,
    input seq_t                               new_seq,
    input logic                               new_take,
    input payload_t                           new_payload,
    input logic                               rep_valid,
    input logic                               rep_take,
    input seq_t                               rep_seq,
    input payload_t                           rep_payload,
    input seq_t                               next_seq,
    input seq_t                               oldest_seq,
    input logic     [BANKS-1:0]               bank_en,
    input logic     [BANKS-1:0]               bank_we,
    input logic     [BANKS-1:0][ROW_BITS-1:0] bank_addr,
    input logic     [BANKS-1:0]               bank_sleep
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

  // RAM access rules of every bank, armed with the reset of this unit
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    jj_sram_sp_chk #(
        .WORDS     (BANK_ROWS),
        .ADDR_WIDTH(ROW_BITS)
    ) u_jj_sram_sp_chk (
        .clk  (clk),
        .rst  (rst),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .sleep(bank_sleep[b])
    );
  end

  // ==========================================================================
  // Stored entries
  // ==========================================================================
  // A copy of every payload taken, at its sequence number modulo DEPTH. A
  // bank write must never land on the row of a live entry, and an offered
  // replay must carry the payload taken with its sequence number.

  localparam int unsigned INDEX_BITS = $clog2(DEPTH);

  typedef logic [INDEX_BITS-1:0] index_t;

  payload_t taken           [DEPTH];
  logic     write_hits_live;

  always_ff @(posedge clk) begin
    if (new_take && new_ok) begin
      taken[index_t'(new_seq)] <= new_payload;
    end
  end

  always_comb begin
    write_hits_live = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      seq_t entry;
      entry = oldest_seq + seq_t'(index_t'(INDEX_BITS'(b * BANK_ROWS + 32'(bank_addr[b])) -
                                           index_t'(oldest_seq)));
      if (bank_we[b] && seq_diff(entry, oldest_seq) < seq_diff(next_seq, oldest_seq)) begin
        write_hits_live = 1'b1;
      end
    end
  end

  new_takes_next :
  assert property (disable iff (!reset_seen || rst) new_ok |-> new_seq == next_seq);

  no_overwrite_live :
  assert property (disable iff (!reset_seen || rst) !write_hits_live);

  replay_payload_matches :
  assert property (disable iff (!reset_seen || rst) rep_valid |-> rep_payload == taken[index_t'(rep_seq)]);

endmodule

bind jj_replay_buf jj_replay_buf_chk #(
    .DEPTH(DEPTH),
    .BANKS(BANKS)
) u_jj_replay_buf_chk (
    .clk        (clk),
    .rst        (rst),
    .link_down  (link_down),
    .new_ok     (replay.new_ok),
    .new_seq    (replay.new_seq),
    .new_take   (replay.new_take),
    .new_payload(replay.new_payload),
    .rep_valid  (replay.rep_valid),
    .rep_take   (replay.rep_take),
    .rep_seq    (replay.rep_seq),
    .rep_payload(replay.rep_payload),
    .next_seq   (next_seq),
    .oldest_seq (oldest_seq),
    .bank_en    (bank_access),
    .bank_we    (bank_we),
    .bank_addr  (bank_addr),
    .bank_sleep (bank_sleep)
);
