// ============================================================================
// m138_miter.sv : Retry controller against mutant M138 from reset
// ============================================================================

module m138_miter
  import jj_pkg::*;
#(
    parameter  int unsigned DEPTH    = 256,
    localparam int unsigned BANKS    = DEPTH / BANK_ROWS,
    localparam int unsigned ROW_BITS = $clog2(BANK_ROWS)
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

  localparam int unsigned OUT_BITS = 4 * SEQ_BITS + 3 * BANKS + BANKS * ROW_BITS + 6;

  logic [OUT_BITS-1:0] clean_out;
  logic [OUT_BITS-1:0] mutant_out;
  logic                started = 1'b0;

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
      .new_ok        (clean_out[OUT_BITS-1]),
      .new_seq       (clean_out[0+:SEQ_BITS]),
      .new_take      (new_take),
      .rep_valid     (clean_out[OUT_BITS-2]),
      .rep_seq       (clean_out[SEQ_BITS+:SEQ_BITS]),
      .rep_take      (rep_take),
      .bank_en       (clean_out[4*SEQ_BITS+:BANKS]),
      .bank_we       (clean_out[4*SEQ_BITS+BANKS+:BANKS]),
      .bank_addr     (clean_out[4*SEQ_BITS+3*BANKS+:BANKS*ROW_BITS]),
      .bank_sleep    (clean_out[4*SEQ_BITS+2*BANKS+:BANKS]),
      .next_seq      (clean_out[2*SEQ_BITS+:SEQ_BITS]),
      .oldest_seq    (clean_out[3*SEQ_BITS+:SEQ_BITS]),
      .window_full   (clean_out[OUT_BITS-3]),
      .empty         (clean_out[OUT_BITS-4]),
      .go_back_event (clean_out[OUT_BITS-5]),
      .protocol_event(clean_out[OUT_BITS-6])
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
      .new_ok        (mutant_out[OUT_BITS-1]),
      .new_seq       (mutant_out[0+:SEQ_BITS]),
      .new_take      (new_take),
      .rep_valid     (mutant_out[OUT_BITS-2]),
      .rep_seq       (mutant_out[SEQ_BITS+:SEQ_BITS]),
      .rep_take      (rep_take),
      .bank_en       (mutant_out[4*SEQ_BITS+:BANKS]),
      .bank_we       (mutant_out[4*SEQ_BITS+BANKS+:BANKS]),
      .bank_addr     (mutant_out[4*SEQ_BITS+3*BANKS+:BANKS*ROW_BITS]),
      .bank_sleep    (mutant_out[4*SEQ_BITS+2*BANKS+:BANKS]),
      .next_seq      (mutant_out[2*SEQ_BITS+:SEQ_BITS]),
      .oldest_seq    (mutant_out[3*SEQ_BITS+:SEQ_BITS]),
      .window_full   (mutant_out[OUT_BITS-3]),
      .empty         (mutant_out[OUT_BITS-4]),
      .go_back_event (mutant_out[OUT_BITS-5]),
      .protocol_event(mutant_out[OUT_BITS-6])
  );

  // ==========================================================================
  // Comparison
  // ==========================================================================
  // Every input is free after a first reset cycle, which is left out of the
  // comparison because each copy starts from its own arbitrary state. The row
  // of a bank is compared only while the bank is enabled, because the RAM
  // wrapper reads it only then (task sram of the proof).

  localparam int unsigned ADDR_LSB = 4 * SEQ_BITS + 3 * BANKS;

  logic [OUT_BITS-1:0] addr_mask;

  always_comb begin
    addr_mask = '1;
    for (int b = 0; b < BANKS; b++) begin
      if (!clean_out[4*SEQ_BITS+b]) begin
        addr_mask[ADDR_LSB+b*ROW_BITS+:ROW_BITS] = '0;
      end
    end
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
    if (started) begin
      assert ((clean_out & addr_mask) == (mutant_out & addr_mask));
    end
  end

  // ==========================================================================
  // Register pairs
  // ==========================================================================

  always_comb begin
    if (started) begin
      assert (u_clean.peer_valid_q == u_mutant.peer_valid_q);
      assert (u_clean.peer_retry_q == u_mutant.peer_retry_q);
      assert (u_clean.peer_go_back_q == u_mutant.peer_go_back_q);
      assert (u_clean.peer_next_q == u_mutant.peer_next_q);
      assert (u_clean.peer_target_q == u_mutant.peer_target_q);
      assert (u_clean.peer_offset_q == u_mutant.peer_offset_q);
      assert (u_clean.next_seq == u_mutant.next_seq);
      assert (u_clean.oldest_seq == u_mutant.oldest_seq);
      assert (u_clean.walk_active == u_mutant.walk_active);
      assert (u_clean.walk_seq == u_mutant.walk_seq);
      assert (u_clean.walk_end == u_mutant.walk_end);
      assert (u_clean.queue_head == u_mutant.queue_head);
      assert (u_clean.queue_count == u_mutant.queue_count);
      for (int i = 0; i < 8; i++) begin
        assert (u_clean.queue_seq[i] == u_mutant.queue_seq[i]);
      end
      assert (u_clean.rep_valid_q == u_mutant.rep_valid_q);
      assert (u_clean.rep_seq_q == u_mutant.rep_seq_q);
      assert (u_clean.sleep == u_mutant.sleep);
      assert (u_clean.sleep_q == u_mutant.sleep_q);
    end
  end

endmodule
