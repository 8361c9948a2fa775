// ============================================================================
// jj_retry_ctrl_chk.sv : Replay window and retransmit assertions
// ============================================================================

module jj_retry_ctrl_chk
  import jj_pkg::*;
#(
    parameter int unsigned DEPTH       = 256,
    parameter int unsigned BANKS       = 4,
    parameter int unsigned BANK_BITS   = 2,
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned QUEUE_BITS  = 3
) (
    input logic clk,
    input logic rst,
    input logic link_down,

    input logic                         peer_valid_q,
    input seq_t                         peer_next_q,
    input logic                         peer_retry_q,
    input logic                         peer_go_back_q,
    input logic [RETRY_OFFSET_BITS-1:0] peer_offset_q,
    input logic                         retrain,
    input seq_t                         next_seq,
    input seq_t                         oldest_seq,
    input seq_t                         in_flight,
    input seq_t                         window_size,

    input logic new_ok,
    input logic new_take,
    input logic rep_valid,
    input seq_t rep_seq,
    input logic rep_take,

    input logic                 read_issue,
    input seq_t                 read_seq,
    input logic                 head_live,
    input logic                 write_issue,
    input logic [BANK_BITS-1:0] read_bank,
    input logic [BANK_BITS-1:0] write_bank,
    input logic [    BANKS-1:0] bank_en,
    input logic [    BANKS-1:0] bank_sleep,
    input logic [    BANKS-1:0] bank_ready,
    input logic                 sleep_all,

    input logic                  walk_active,
    input seq_t                  walk_seq,
    input seq_t                  walk_end,
    input seq_t                  queue_seq  [QUEUE_DEPTH],
    input logic [QUEUE_BITS-1:0] queue_head,
    input logic [  QUEUE_BITS:0] queue_count,

    input logic restart,
    input seq_t oldest_after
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
  // Queue contents
  // ==========================================================================

  logic queue_unique;

  always_comb begin
    queue_unique = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int j = i + 1; j < QUEUE_DEPTH; j++) begin
        if (32'(QUEUE_BITS'(i - 32'(queue_head))) < 32'(queue_count) &&
            32'(QUEUE_BITS'(j - 32'(queue_head))) < 32'(queue_count) &&
            queue_seq[i] == queue_seq[j]) begin
          queue_unique = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Freeing
  // ==========================================================================

  // U moves only to one above an accepted cumulative ACK, never past N
  freed_by_ack :
  assert property (disable iff (!reset_seen || rst) oldest_seq != $past(
      oldest_seq
  ) |-> $past(
      rst || link_down
  ) || ($past(
      peer_valid_q
  ) && oldest_seq == $past(
      peer_next_q
  ) && seq_diff(
      oldest_seq, $past(oldest_seq)
  ) <= seq_diff(
      $past(next_seq), $past(oldest_seq)
  )));

  window_bound :
  assert property (disable iff (!reset_seen || rst) 32'(in_flight) <= DEPTH);

  in_flight_span :
  assert property (disable iff (!reset_seen || rst) in_flight == seq_diff(next_seq, oldest_seq));

  next_follows_writes :
  assert property (disable iff (!reset_seen || rst) !link_down |=> next_seq == $past(
      next_seq
  ) + seq_t'($past(
      write_issue
  )));

  new_within_window :
  assert property (disable iff (!reset_seen || rst) write_issue |-> in_flight < window_size);

  // ==========================================================================
  // Builder handshakes
  // ==========================================================================

  new_take_allowed :
  assert property (disable iff (!reset_seen || rst) new_take |-> new_ok);

  rep_take_allowed :
  assert property (disable iff (!reset_seen || rst) rep_take |-> rep_valid);

  replay_before_new :
  assert property (disable iff (!reset_seen || rst) new_ok |-> !rep_valid);

  rep_held :
  assert property (disable iff (!reset_seen || rst)
      rep_valid && !rep_take |=> rst || link_down || (rep_valid && $stable(
      rep_seq
  )));

  // ==========================================================================
  // Replay reads
  // ==========================================================================

  read_live :
  assert property (disable iff (!reset_seen || rst) read_issue |-> seq_diff(
      read_seq, oldest_seq
  ) < in_flight);

  walk_bounds :
  assert property (disable iff (!reset_seen || rst) walk_active |-> seq_diff(
      walk_seq, oldest_seq
  ) < seq_diff(
      walk_end, oldest_seq
  ) && seq_diff(
      walk_end, oldest_seq
  ) <= in_flight);

  bank_collision_free :
  assert property (disable iff (!reset_seen || rst) write_issue && read_issue |-> write_bank != read_bank);

  access_awake :
  assert property (disable iff (!reset_seen || rst) (bank_en & ~bank_ready) == '0);

  access_not_asleep :
  assert property (disable iff (!reset_seen || rst) (bank_en & bank_sleep) == '0);

  // Banks of live entries and of the offered replay
  logic [BANKS-1:0] holding;

  always_comb begin
    holding = '0;
    for (int offset = 0; offset < DEPTH; offset++) begin
      if (seq_t'(offset) < in_flight) begin
        holding[BANK_BITS'((oldest_seq+seq_t'(offset))>>$clog2(BANK_ROWS))] = 1'b1;
      end
    end
    if (rep_valid) begin
      holding[BANK_BITS'(rep_seq>>$clog2(BANK_ROWS))] = 1'b1;
    end
  end

  no_sleep_with_entry :
  assert property (disable iff (!reset_seen || rst) (bank_sleep & holding) == '0);

  asleep_after_sleep_all :
  assert property (disable iff (!reset_seen || rst) sleep_all |=> bank_sleep == '1 && !new_ok);

  // ==========================================================================
  // Selective queue
  // ==========================================================================

  queue_bound :
  assert property (disable iff (!reset_seen || rst) 32'(queue_count) <= QUEUE_DEPTH);

  queue_merged :
  assert property (disable iff (!reset_seen || rst) queue_unique);

  // ==========================================================================
  // Go-back order
  // ==========================================================================
  // A go-back or retrain walks from the U after the ACK of its header up to
  // the N of that cycle. Each walk read must be the next entry, or U once an
  // ACK has freed the entries in between, so no entry is read twice in one
  // walk and none is passed over.

  logic go_back_seen;
  logic read_walked;
  logic read_queued;
  logic walk_on;
  seq_t walk_base;
  seq_t walk_next;
  seq_t walk_stop;
  seq_t walk_expect;
  logic walk_pending;

  assign go_back_seen = (peer_valid_q && peer_retry_q && peer_go_back_q) || retrain;
  assign read_walked = read_issue && !head_live;
  assign read_queued = read_issue && head_live;
  assign walk_expect = (seq_diff(
      oldest_seq, walk_base
  ) > seq_diff(
      walk_next, walk_base
  )) ? oldest_seq : walk_next;
  assign walk_pending = walk_on && seq_diff(
      walk_expect, walk_base
  ) < seq_diff(
      walk_stop, walk_base
  );

  always_ff @(posedge clk) begin
    if (rst || link_down) begin
      walk_on   <= 1'b0;
      walk_base <= '0;
      walk_next <= '0;
      walk_stop <= '0;
    end else if (go_back_seen) begin
      walk_on   <= 1'b1;
      walk_base <= oldest_after;
      walk_next <= oldest_after;
      walk_stop <= next_seq;
    end else begin
      walk_on <= walk_pending;
      if (read_walked) begin
        walk_next <= read_seq + seq_t'(1);
      end
    end
  end

  walk_in_order :
  assert property (disable iff (!reset_seen || rst) read_walked |-> walk_pending && read_seq == walk_expect);

  walk_continues :
  assert property (disable iff (!reset_seen || rst)
      walk_pending && !link_down && (!rep_valid || rep_take) |-> read_issue);

  walk_follows :
  assert property (disable iff (!reset_seen || rst) walk_active == walk_pending);

  read_offered :
  assert property (disable iff (!reset_seen || rst)
      read_issue |=> link_down || (rep_valid && rep_seq == $past(
      read_seq
  )));

  // ==========================================================================
  // Selective requests
  // ==========================================================================
  // A request inside the window after its ACK marks its entry until a
  // selective read of it, a go-back or a retrain. A request that arrives in
  // the cycle of the read marks the entry again.

  logic [SEQ_SPACE-1:0] requested;
  seq_t                 request_seq;
  logic                 request_in_window;

  assign request_seq = peer_next_q + seq_t'(peer_offset_q);
  assign request_in_window = peer_valid_q && peer_retry_q && !peer_go_back_q && seq_diff(
      request_seq, oldest_after
  ) < seq_diff(
      next_seq, oldest_after
  );

  always_ff @(posedge clk) begin
    if (rst || link_down || go_back_seen) begin
      requested <= '0;
    end else begin
      if (read_queued) begin
        requested[read_seq] <= 1'b0;
      end
      if (request_in_window) begin
        requested[request_seq] <= 1'b1;
      end
    end
  end

  selective_requested :
  assert property (disable iff (!reset_seen || rst) read_queued |-> requested[read_seq]);

  // ==========================================================================
  // Go-back coverage
  // ==========================================================================
  // Every entry between U and N at a go-back or retrain is owed a resend
  // until it is read for replay or acknowledged, and an owed entry must lie
  // ahead of the walk. The window never exceeds DEPTH, so slot k tracks the
  // live entry whose sequence number is k modulo DEPTH.

  localparam int unsigned WINDOW_BITS = $clog2(DEPTH);

  typedef logic [WINDOW_BITS-1:0] window_slot_t;

  function automatic seq_t slot_entry(input seq_t base, input seq_t slot);
    return base + seq_t'(window_slot_t'(slot - base));
  endfunction

  logic [DEPTH-1:0] owed;
  logic             owed_ahead;

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      seq_t entry;
      logic live_after;
      entry      = slot_entry(oldest_after, seq_t'(slot));
      live_after = seq_diff(entry, oldest_after) < seq_diff(next_seq, oldest_after);
      if (rst || link_down) begin
        owed[slot] <= 1'b0;
      end else if (restart) begin
        owed[slot] <= live_after;
      end else if (!live_after || (read_issue && read_seq == entry)) begin
        owed[slot] <= 1'b0;
      end
    end
  end

  always_comb begin
    owed_ahead = 1'b1;
    for (int slot = 0; slot < DEPTH; slot++) begin
      seq_t entry;
      entry = slot_entry(oldest_seq, seq_t'(slot));
      if (owed[slot] && !(walk_active && seq_diff(
              entry, walk_seq
          ) < seq_diff(
              walk_end, walk_seq
          ))) begin
        owed_ahead = 1'b0;
      end
    end
  end

  go_back_reaches_owed :
  assert property (disable iff (!reset_seen || rst) owed_ahead);

  // ==========================================================================
  // Known outputs
  // ==========================================================================

  outputs_known :
  assert property (disable iff (!reset_seen || rst) !$isunknown(
      {new_ok, rep_valid, bank_en, bank_sleep}
  ));

endmodule

bind jj_retry_ctrl jj_retry_ctrl_chk #(
    .DEPTH      (DEPTH),
    .BANKS      (BANKS),
    .BANK_BITS  (BANK_BITS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .QUEUE_BITS (QUEUE_BITS)
) u_jj_retry_ctrl_chk (
    .clk           (clk),
    .rst           (rst),
    .link_down     (link_down),
    .peer_valid_q  (peer_valid_q),
    .peer_next_q   (peer_next_q),
    .peer_retry_q  (peer_retry_q),
    .peer_go_back_q(peer_go_back_q),
    .peer_offset_q (peer_offset_q),
    .retrain       (retrain),
    .next_seq      (next_seq),
    .oldest_seq    (oldest_seq),
    .in_flight     (in_flight),
    .window_size   (window_size),
    .new_ok        (new_ok),
    .new_take      (new_take),
    .rep_valid     (rep_valid),
    .rep_seq       (rep_seq),
    .rep_take      (rep_take),
    .read_issue    (read_issue),
    .read_seq      (read_seq),
    .head_live     (head_live),
    .write_issue   (write_issue),
    .read_bank     (read_bank),
    .write_bank    (write_bank),
    .bank_en       (bank_en),
    .bank_sleep    (bank_sleep),
    .bank_ready    (bank_ready),
    .sleep_all     (sleep_all),
    .walk_active   (walk_active),
    .walk_seq      (walk_seq),
    .walk_end      (walk_end),
    .queue_seq     (queue_seq),
    .queue_head    (queue_head),
    .queue_count   (queue_count),
    .restart       (restart),
    .oldest_after  (oldest_after)
);
