// ============================================================================
// retry_ctrl_prove.sv : Replay window, go-back walk and selective reads
// ============================================================================

module retry_ctrl_prove
  import jj_pkg::*;
#(
    parameter int unsigned DEPTH = 64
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
    input logic        rep_take,
    input seq_t        watch_init
);

  logic new_ok;
  logic rep_valid;
  seq_t rep_seq;
  seq_t next_seq;
  seq_t oldest_seq;
  logic started = 1'b0;
  seq_t watch;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Watched sequence number, taken in the first step and held
  always_ff @(posedge clk) begin
    if (!started) begin
      watch <= watch_init;
    end
  end

  jj_retry_ctrl #(
      .DEPTH(DEPTH)
  ) u_retry (
      .clk           (clk),
      .rst           (rst),
      .link_down     (link_down),
      .retrain       (retrain),
      .peer_depth    (peer_depth),
      .sleep_all     (sleep_all),
      .peer_valid    (peer_valid),
      .peer_ack      (peer_ack),
      .peer_msg      (peer_msg),
      .new_ok        (new_ok),
      .new_seq       (),
      .new_take      (new_take),
      .rep_valid     (rep_valid),
      .rep_seq       (rep_seq),
      .rep_take      (rep_take),
      .bank_en       (),
      .bank_we       (),
      .bank_addr     (),
      .bank_sleep    (),
      .next_seq      (next_seq),
      .oldest_seq    (oldest_seq),
      .window_full   (),
      .empty         (),
      .go_back_event (),
      .protocol_event()
  );

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // ==========================================================================
  // Go-back coverage
  // ==========================================================================
  // The watched entry is owed a resend from a go-back or retrain that finds
  // it between U and N, until it is read for replay, acknowledged or the
  // link goes down.

  logic owed;
  logic watch_live_after;
  logic watch_read;

  assign watch_live_after = seq_diff(
      watch, u_retry.oldest_after
  ) < seq_diff(
      next_seq, u_retry.oldest_after
  );
  assign watch_read = u_retry.read_issue && u_retry.read_seq == watch;

  always_ff @(posedge clk) begin
    if (rst || link_down) begin
      owed <= 1'b0;
    end else if (u_retry.restart) begin
      owed <= watch_live_after;
    end else if (watch_read || !watch_live_after) begin
      owed <= 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (started && !rst) begin
      window_in_depth : assert (32'(seq_diff(next_seq, oldest_seq)) <= DEPTH);
      no_overwrite : assert (!(new_take && new_ok) || 32'(seq_diff(next_seq, oldest_seq)) < DEPTH);
      read_names_live_entry :
      assert (!u_retry.read_issue || seq_diff(
          u_retry.read_seq, oldest_seq
      ) < seq_diff(
          next_seq, oldest_seq
      ));
      owed_is_live : assert (!owed || seq_diff(watch, oldest_seq) < seq_diff(next_seq, oldest_seq));
      walk_in_window :
      assert (!u_retry.walk_active || (seq_diff(
          u_retry.walk_seq, oldest_seq
      ) < seq_diff(
          u_retry.walk_end, oldest_seq
      ) && seq_diff(
          u_retry.walk_end, oldest_seq
      ) <= seq_diff(
          next_seq, oldest_seq
      )));
      go_back_reaches_owed :
      assert (!owed || (u_retry.walk_active && seq_diff(
          watch, u_retry.walk_seq
      ) < seq_diff(
          u_retry.walk_end, u_retry.walk_seq
      )));
    end
  end

endmodule
