// ============================================================================
// replay_buf_prove.sv : Replay storage, go-back order and selective reads
// ============================================================================

module replay_buf_prove
  import jj_pkg::*;
#(
    parameter int unsigned DEPTH = 64
) (
    input logic        clk,
    input logic        rst,
    input logic        link_down,
    input logic        retrain,
    input depth_code_e peer_depth,
    input logic        hold_new,
    input logic        sleep_all,
    input logic        peer_valid,
    input seq_t        peer_ack,
    input msg_t        peer_msg,
    input logic        new_take,
    input logic        rep_take,
    input seq_t        watch_init
);

  localparam int unsigned ROW_BITS = $clog2(BANK_ROWS);
  localparam int unsigned BANKS = DEPTH / BANK_ROWS;
  localparam int unsigned BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_BITS = 3;

  logic started = 1'b0;
  seq_t watch;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Watched sequence number, taken in the first cycle and held
  always_ff @(posedge clk) begin
    if (!started) begin
      watch <= watch_init;
    end
  end

  // ==========================================================================
  // Unit
  // ==========================================================================
  // Bit 0 of the payload marks the watched flit, every other bit is zero

  jj_peer_if peer ();
  jj_replay_if replay ();

  seq_t next_seq;
  seq_t oldest_seq;

  assign peer.valid         = peer_valid;
  assign peer.hdr           = '{data: 1'b0, seq: '0, ack: peer_ack, msg: peer_msg};
  assign replay.new_take    = new_take;
  assign replay.new_payload = payload_t'(replay.new_seq == watch);
  assign replay.rep_take    = rep_take;

  jj_replay_buf #(
      .DEPTH(DEPTH)
  ) u_buf (
      .clk           (clk),
      .rst           (rst),
      .link_down     (link_down),
      .retrain       (retrain),
      .peer_depth    (peer_depth),
      .hold_new      (hold_new),
      .sleep_all     (sleep_all),
      .peer          (peer),
      .replay        (replay),
      .bank_en       (),
      .next_seq      (next_seq),
      .oldest_seq    (oldest_seq),
      .window_full   (),
      .empty         (),
      .go_back_event (),
      .protocol_event()
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  // N and U as the specification keeps them, from the header fields taken
  // one cycle late as the header loop registers them

  logic       clear;
  logic       hdr_valid;
  seq_t       hdr_next;
  logic       hdr_retry;
  logic       hdr_go_back;
  logic [7:0] hdr_offset;

  assign clear = rst || link_down;

  always_ff @(posedge clk) begin
    if (clear) begin
      hdr_valid   <= 1'b0;
      hdr_next    <= '0;
      hdr_retry   <= 1'b0;
      hdr_go_back <= 1'b0;
      hdr_offset  <= '0;
    end else begin
      hdr_valid   <= peer_valid;
      hdr_next    <= peer_ack + seq_t'(1);
      hdr_retry   <= peer_msg[10:9] == 2'b01;
      hdr_go_back <= peer_msg[8];
      hdr_offset  <= peer_msg[7:0];
    end
  end

  seq_t ref_next;
  seq_t ref_oldest;
  seq_t in_flight;
  seq_t oldest_after;
  seq_t target;
  logic wrote;
  logic ack_valid;
  logic restart;
  logic select_req;
  logic watch_live;

  assign wrote = new_take && replay.new_ok;
  assign in_flight = ref_next - ref_oldest;
  assign ack_valid = hdr_valid && seq_t'(hdr_next - ref_oldest) <= in_flight;
  assign oldest_after = ack_valid ? hdr_next : ref_oldest;
  assign restart = (hdr_valid && hdr_retry && hdr_go_back) || retrain;
  assign target = hdr_next + seq_t'(hdr_offset);
  assign select_req   = hdr_valid && hdr_retry && !hdr_go_back &&
      seq_t'(target - oldest_after) < seq_t'(ref_next - oldest_after);
  assign watch_live = seq_t'(watch - ref_oldest) < in_flight;

  // Go-back walk from U to the N of its request, skipping freed entries
  logic walk_on;
  seq_t walk_base;
  seq_t walk_next;
  seq_t walk_stop;
  seq_t walk_expect;
  logic walk_pending;

  assign walk_expect = (seq_t'(ref_oldest - walk_base) > seq_t'(walk_next - walk_base)) ?
      ref_oldest : walk_next;
  assign walk_pending = walk_on && seq_t'(walk_expect - walk_base) < seq_t'(walk_stop - walk_base);

  // Reads of the controller, from the selective queue or from the walk
  logic read_issue;
  seq_t read_seq;
  logic read_queued;
  logic read_walked;

  assign read_issue  = u_buf.u_retry_ctrl.read_issue;
  assign read_seq    = u_buf.u_retry_ctrl.read_seq;
  assign read_queued = read_issue && u_buf.u_retry_ctrl.head_live;
  assign read_walked = read_issue && !u_buf.u_retry_ctrl.head_live;

  logic watch_requested;

  always_ff @(posedge clk) begin
    if (clear) begin
      ref_next        <= '0;
      ref_oldest      <= '0;
      walk_on         <= 1'b0;
      walk_base       <= '0;
      walk_next       <= '0;
      walk_stop       <= '0;
      watch_requested <= 1'b0;
    end else begin
      ref_next   <= ref_next + seq_t'(wrote);
      ref_oldest <= oldest_after;

      if (restart) begin
        walk_on   <= 1'b1;
        walk_base <= oldest_after;
        walk_next <= oldest_after;
        walk_stop <= ref_next;
      end else begin
        walk_on <= walk_pending;
        if (read_walked) begin
          walk_next <= read_seq + seq_t'(1);
        end
      end

      if (restart) begin
        watch_requested <= 1'b0;
      end else if (select_req && target == watch) begin
        watch_requested <= 1'b1;
      end else if (read_queued && read_seq == watch) begin
        watch_requested <= 1'b0;
      end
    end
  end

  // Reads and offers of the cycle before
  logic read_q;
  seq_t read_seq_q;
  logic offer_q;
  seq_t offer_seq_q;

  always_ff @(posedge clk) begin
    if (clear) begin
      read_q  <= 1'b0;
      offer_q <= 1'b0;
    end else begin
      read_q  <= read_issue;
      offer_q <= replay.rep_valid && !rep_take;
    end
    read_seq_q  <= read_seq;
    offer_seq_q <= replay.rep_seq;
  end

  // Bank sleep of the cycle before
  logic [BANKS-1:0] sleep_q;

  always_ff @(posedge clk) begin
    sleep_q <= u_buf.bank_sleep;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // The flit builder takes only what the buffer offers, as the replay port
  // handshake requires and the buffer checker asserts
  always_comb begin
    if (new_take) begin
      assume (replay.new_ok);
    end
    if (rep_take) begin
      assume (replay.rep_valid);
    end
  end

  // Datapath sleep only in SLEEP, which is entered with an empty replay
  // buffer (Interface Specification, section 9.2)
  always_comb begin
    if (sleep_all) begin
      assume (ref_next == ref_oldest && !replay.rep_valid);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [BANK_BITS-1:0] watch_bank;
  logic                 watch_row_written;
  seq_t                 window;

  assign watch_bank = BANK_BITS'((watch >> ROW_BITS) & seq_t'(BANKS - 1));
  assign window = (peer_depth == DEPTH_256 && DEPTH >= 256) ? seq_t'(256) :
      ((peer_depth != DEPTH_64 && DEPTH >= 128) ? seq_t'(128) : seq_t'(64));
  assign watch_row_written = u_buf.bank_we[watch_bank] &&
      u_buf.bank_addr[watch_bank] == watch[ROW_BITS-1:0];

  always_comb begin
    if (started && !clear) begin
      window_follows :
      assert (next_seq == ref_next && oldest_seq == ref_oldest && replay.new_seq == ref_next);
      new_within_window : assert (!wrote || in_flight < window);
      no_overwrite_live : assert (!(watch_row_written && watch_live));
      replay_payload_matches :
      assert (!(replay.rep_valid && replay.rep_seq == watch) || replay.rep_payload[0]);
      read_offered : assert (!read_q || (replay.rep_valid && replay.rep_seq == read_seq_q));
      offer_held : assert (!offer_q || (replay.rep_valid && replay.rep_seq == offer_seq_q));
      walk_in_order : assert (!read_walked || (walk_pending && read_seq == walk_expect));
      walk_continues : assert (!(walk_pending && (!replay.rep_valid || rep_take)) || read_issue);
      selective_live : assert (!read_queued || seq_t'(read_seq - ref_oldest) < in_flight);
      selective_requested : assert (!(read_queued && read_seq == watch) || watch_requested);
      access_awake : assert ((u_buf.bank_access & u_buf.bank_sleep) == '0);
      access_after_wake : assert ((u_buf.bank_access & (u_buf.bank_sleep ^ sleep_q)) == '0);
    end
  end

  // ==========================================================================
  // Strengthening
  // ==========================================================================
  // Invariants of the design that the induction step needs

  logic                               watch_queued;
  logic                               watch_queued_twice;
  logic [    BANKS-1:0]               mark_held;
  logic [    BANKS-1:0][ROW_BITS-1:0] mark_row;
  logic [    BANKS-1:0]               read_mark;
  logic [BANK_BITS-1:0]               offer_bank;

  for (genvar b = 0; b < BANKS; b++) begin : g_look
    assign mark_held[b] = u_buf.g_bank[b].u_sram.mark_held;
    assign mark_row[b]  = u_buf.g_bank[b].u_sram.mark_row;
    assign read_mark[b] = u_buf.g_bank[b].u_sram.read_mark;
  end

  assign offer_bank = BANK_BITS'((u_buf.u_retry_ctrl.rep_seq_q >> ROW_BITS) & seq_t'(BANKS - 1));

  always_comb begin
    int unsigned count;
    count = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (32'(QUEUE_BITS'(i - 32'(u_buf.u_retry_ctrl.queue_head))) < 32'(u_buf.u_retry_ctrl.queue_count) &&
          u_buf.u_retry_ctrl.queue_seq[i] == watch) begin
        count++;
      end
    end
    watch_queued       = count != 0;
    watch_queued_twice = count > 1;
  end

  always_comb begin
    if (started && !rst) begin
      header_follows :
      assert (u_buf.u_retry_ctrl.peer_valid_q == hdr_valid &&
              u_buf.u_retry_ctrl.peer_next_q == hdr_next &&
              u_buf.u_retry_ctrl.peer_retry_q == hdr_retry &&
              u_buf.u_retry_ctrl.peer_go_back_q == hdr_go_back &&
              u_buf.u_retry_ctrl.peer_offset_q == hdr_offset);
      window_in_depth : assert (32'(in_flight) <= DEPTH);
      walk_follows : assert (u_buf.u_retry_ctrl.walk_active == walk_pending);
      walk_position :
      assert (!walk_pending || (u_buf.u_retry_ctrl.walk_seq == walk_expect &&
                                u_buf.u_retry_ctrl.walk_end == walk_stop));
      walk_span :
      assert (!walk_pending || (32'(seq_t'(ref_next - walk_base)) <= 2 * DEPTH &&
                                seq_t'(ref_oldest - walk_base) <= seq_t'(ref_next - walk_base) &&
                                seq_t'(walk_stop - walk_base) <= seq_t'(ref_next - walk_base) &&
                                seq_t'(walk_next - walk_base) <= seq_t'(walk_stop - walk_base)));
      queue_bound : assert (32'(u_buf.u_retry_ctrl.queue_count) <= QUEUE_DEPTH);
      queued_requested : assert (!watch_queued || watch_requested);
      queued_once : assert (!watch_queued_twice);
      live_marked :
      assert (!watch_live || (mark_held[watch_bank] && !u_buf.bank_sleep[watch_bank] &&
                              mark_row[watch_bank] == watch[ROW_BITS-1:0]));
      offer_marked :
      assert (!(u_buf.u_retry_ctrl.rep_valid_q && u_buf.u_retry_ctrl.rep_seq_q == watch) ||
              read_mark[watch_bank]);
      offer_awake : assert (!u_buf.u_retry_ctrl.rep_valid_q || !u_buf.bank_sleep[offer_bank]);
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================
  // Run by the cover runs, so that no property above holds only
  // because its trigger is out of reach

  always_comb begin
    if (started && !clear) begin
      walk_reads_watch : cover (read_walked && read_seq == watch && read_seq != walk_base);
      walk_skips_freed : cover (read_walked && read_seq != walk_next);
      selective_reads_watch : cover (read_queued && read_seq == watch && walk_pending);
      watch_resent : cover (replay.rep_valid && rep_take && replay.rep_seq == watch);
      walk_over_ten : cover (walk_pending && in_flight == seq_t'(10));
    end
  end

  // Several banks only
  if (BANKS > 1) begin : g_banks_reach
    always_comb begin
      if (started && !clear) begin
        sleep_beside_live : cover (u_buf.bank_sleep != '0 && in_flight != '0);
      end
    end
  end

endmodule
