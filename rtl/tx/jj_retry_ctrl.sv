// ============================================================================
// jj_retry_ctrl.sv : Replay window, ACK processing and retransmit control
// ============================================================================

module jj_retry_ctrl
  import jj_pkg::*;
#(
    parameter  int unsigned DEPTH     = 256,
    localparam int unsigned BANKS     = DEPTH / BANK_ROWS,
    localparam int unsigned ROW_BITS  = $clog2(BANK_ROWS),
    localparam int unsigned BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1
) (
    input logic clk,
    input logic rst,

    // Link state
    input logic        link_down,
    input logic        retrain,
    input depth_code_e peer_depth,
    input logic        sleep_all,

    // Trusted peer headers
    input logic peer_valid,
    input seq_t peer_ack,
    input msg_t peer_msg,

    // Flit builder
    output logic new_ok,
    output seq_t new_seq,
    input  logic new_take,
    output logic rep_valid,
    output seq_t rep_seq,
    input  logic rep_take,

    // Replay banks
    output logic [BANKS-1:0]               bank_en,
    output logic [BANKS-1:0]               bank_we,
    output logic [BANKS-1:0][ROW_BITS-1:0] bank_addr,
    output logic [BANKS-1:0]               bank_sleep,

    // Status and events
    output seq_t next_seq,
    output seq_t oldest_seq,
    output logic window_full,
    output logic empty,
    output logic go_back_event,
    output logic protocol_event
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_BITS = $clog2(QUEUE_DEPTH);
  localparam int unsigned INDEX_BITS = $clog2(DEPTH);

  // Bank 0 is awake after reset, ready for the first new flit
  localparam logic [BANKS-1:0] SLEEP_RESET = ~BANKS'(1);

  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [QUEUE_BITS-1:0] queue_ptr_t;
  typedef logic [QUEUE_BITS:0] queue_count_t;

  function automatic bank_t bank_of(input seq_t seq);
    return bank_t'((seq >> ROW_BITS) & seq_t'(BANKS - 1));
  endfunction

  function automatic seq_t window_of(input depth_code_e code);
    seq_t window;
    case (code)
      DEPTH_128: window = seq_t'(128);
      DEPTH_256: window = seq_t'(256);
      default:   window = seq_t'(64);
    endcase
    return window;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  logic clear;

  logic peer_valid_q;
  logic peer_retry_q;
  logic peer_go_back_q;
  seq_t peer_next_q;
  seq_t peer_target_q;
  logic [RETRY_OFFSET_BITS-1:0] peer_offset_q;

  logic walk_active;
  seq_t walk_seq;
  seq_t walk_end;

  seq_t queue_seq[QUEUE_DEPTH];
  queue_ptr_t queue_head;
  queue_count_t queue_count;

  logic rep_valid_q;
  seq_t rep_seq_q;

  logic [BANKS-1:0] sleep;
  logic [BANKS-1:0] sleep_q;

  assign clear = rst || link_down;

  // ==========================================================================
  // Window
  // ==========================================================================

  seq_t in_flight;
  seq_t peer_window;
  seq_t window_size;

  assign in_flight   = next_seq - oldest_seq;
  assign peer_window = window_of(peer_depth);
  assign window_size = (peer_window < seq_t'(DEPTH)) ? peer_window : seq_t'(DEPTH);
  assign window_full = in_flight >= window_size;
  assign empty       = in_flight == '0 && !rep_valid_q;

  // ==========================================================================
  // Peer header register
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (clear) begin
      peer_valid_q   <= 1'b0;
      peer_retry_q   <= 1'b0;
      peer_go_back_q <= 1'b0;
      peer_next_q    <= '0;
      peer_target_q  <= '0;
      peer_offset_q  <= '0;
    end else begin
      peer_valid_q   <= peer_valid;
      peer_retry_q   <= msg_is_retry(peer_msg);
      peer_go_back_q <= msg_retry_go_back(peer_msg);
      peer_next_q    <= peer_ack + seq_t'(1);
      peer_target_q  <= peer_ack + seq_t'(1) + seq_t'(msg_arg8(peer_msg));
      peer_offset_q  <= msg_arg8(peer_msg);
    end
  end

  // ==========================================================================
  // ACK and RETRY
  // ==========================================================================
  // An ACK is accepted when ACK + 1 lies between U and N. The RETRY of the
  // same header is taken against U after the ACK, accepted or not.

  logic ack_ok;
  seq_t oldest_after;
  seq_t freed_count;
  seq_t room_after_ack;
  seq_t target_distance;
  logic target_in_window;
  logic go_back_req;
  logic selective_req;
  logic restart;

  assign ack_ok = peer_valid_q && seq_diff(peer_next_q, oldest_seq) <= in_flight;
  assign oldest_after = ack_ok ? peer_next_q : oldest_seq;
  assign freed_count = oldest_after - oldest_seq;

  // With the ACK accepted U becomes ACK + 1, so the offset alone is compared
  assign room_after_ack = next_seq - peer_next_q;
  assign target_distance = peer_target_q - oldest_seq;
  assign target_in_window = ack_ok ? seq_t'(peer_offset_q) < room_after_ack :
      target_distance < in_flight;

  assign go_back_req = peer_valid_q && peer_retry_q && peer_go_back_q;
  assign selective_req = peer_valid_q && peer_retry_q && !peer_go_back_q && target_in_window;
  assign restart = go_back_req || retrain;

  // ==========================================================================
  // Replay read select
  // ==========================================================================
  // The selective queue goes ahead of the go-back walk. A queue head that an
  // ACK has freed is dropped without a read.

  seq_t head_seq;
  logic head_live;
  logic head_stale;
  logic read_want;
  seq_t read_seq;
  logic read_issue;
  logic rep_taken;
  bank_t read_bank;
  bank_t write_bank;
  logic write_issue;
  logic [BANKS-1:0] bank_ready;

  assign head_seq = queue_seq[queue_head];
  assign head_live = queue_count != '0 && seq_diff(head_seq, oldest_seq) < in_flight;
  assign head_stale = queue_count != '0 && !head_live;

  assign read_want = head_live || walk_active;
  assign read_seq = head_live ? head_seq : walk_seq;
  assign read_bank = bank_of(read_seq);
  assign rep_taken = rep_take && rep_valid;
  assign read_issue = !clear && read_want && (!rep_valid_q || rep_taken);

  // ==========================================================================
  // New flits
  // ==========================================================================
  // New flits wait while a replay is offered, at window full, while every
  // bank is put to sleep, and when a replay read would use the bank of N in
  // the same cycle.

  assign bank_ready = ~(sleep | sleep_q);
  assign write_bank = bank_of(next_seq);

  assign new_ok = !clear && !sleep_all && !window_full && !rep_valid_q &&
      !(read_want && read_bank == write_bank) && bank_ready[write_bank];
  assign new_seq = next_seq;
  assign write_issue = new_take && new_ok;

  // ==========================================================================
  // Sequence state
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (clear) begin
      next_seq   <= '0;
      oldest_seq <= '0;
    end else begin
      next_seq   <= next_seq + seq_t'(write_issue);
      oldest_seq <= oldest_after;
    end
  end

  // ==========================================================================
  // Go-back walk
  // ==========================================================================
  // The walk covers ACK + 1 up to the N seen with the request. An ACK that
  // overtakes it moves it forward, and a new request starts it again.

  seq_t walk_step;
  seq_t walk_offset;
  seq_t walk_span;
  logic walk_freed;
  seq_t walk_from;
  seq_t walk_reach;

  assign walk_step   = walk_seq + seq_t'(read_issue && !head_live);
  assign walk_offset = walk_step - oldest_seq;
  assign walk_span   = walk_end - oldest_seq;
  assign walk_freed  = walk_offset < freed_count;
  assign walk_from   = walk_freed ? oldest_after : walk_step;
  assign walk_reach  = walk_freed ? freed_count : walk_offset;

  always_ff @(posedge clk) begin
    if (clear) begin
      walk_active <= 1'b0;
      walk_seq    <= '0;
      walk_end    <= '0;
    end else if (restart) begin
      walk_active <= next_seq != oldest_after;
      walk_seq    <= oldest_after;
      walk_end    <= next_seq;
    end else if (walk_active) begin
      walk_active <= walk_reach < walk_span;
      walk_seq    <= walk_from;
    end
  end

  // ==========================================================================
  // Selective queue
  // ==========================================================================
  // A request already queued or still ahead of the walk is merged. A
  // request that finds the queue full is dropped, and the hole timer of the
  // peer asks again.

  logic [QUEUE_DEPTH-1:0] queue_match;
  logic target_walked;
  logic queue_merge;
  logic queue_full;
  logic queue_push;
  logic queue_pop;
  queue_ptr_t queue_tail;
  seq_t walk_distance;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_match
    queue_ptr_t slot_offset;

    assign slot_offset = queue_ptr_t'(i) - queue_head;
    assign queue_match[i] = queue_count_t'(slot_offset) < queue_count &&
        queue_seq[i] == peer_target_q;
  end

  assign walk_distance = walk_seq - oldest_seq;
  assign target_walked = walk_active && target_distance >= walk_distance &&
      target_distance < walk_span;

  assign queue_merge = (|queue_match) || target_walked;
  assign queue_full = queue_count == queue_count_t'(QUEUE_DEPTH);
  assign queue_push = selective_req && !restart && !queue_merge && !queue_full;
  assign queue_pop = head_stale || (read_issue && head_live);
  assign queue_tail = queue_head + queue_ptr_t'(queue_count);

  always_ff @(posedge clk) begin
    if (clear || restart) begin
      queue_head  <= '0;
      queue_count <= '0;
    end else begin
      queue_head  <= queue_head + queue_ptr_t'(queue_pop);
      queue_count <= queue_count + queue_count_t'(queue_push) - queue_count_t'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        queue_seq[i] <= '0;
      end
    end else if (queue_push) begin
      queue_seq[queue_tail] <= peer_target_q;
    end
  end

  // ==========================================================================
  // Replay output
  // ==========================================================================
  // The bank read data is the payload, so the bank of an offered replay is
  // neither accessed nor put to sleep until the builder takes it.

  always_ff @(posedge clk) begin
    if (clear) begin
      rep_valid_q <= 1'b0;
      rep_seq_q   <= '0;
    end else if (read_issue) begin
      rep_valid_q <= 1'b1;
      rep_seq_q   <= read_seq;
    end else if (rep_taken) begin
      rep_valid_q <= 1'b0;
    end
  end

  assign rep_valid = rep_valid_q && !clear;
  assign rep_seq   = rep_seq_q;

  // ==========================================================================
  // Bank access
  // ==========================================================================

  // The row of a bank follows the read it may serve, and otherwise the
  // write slot, so the row never waits for the take of the new flit. The two
  // never meet in one bank, because new_ok excludes the bank of a read.
  for (genvar b = 0; b < BANKS; b++) begin : g_access
    logic read_here;

    assign read_here    = read_want && read_bank == bank_t'(b);
    assign bank_we[b]   = write_issue && write_bank == bank_t'(b);
    assign bank_en[b]   = bank_we[b] || (read_issue && read_bank == bank_t'(b));
    assign bank_addr[b] = read_here ? read_seq[ROW_BITS-1:0] : next_seq[ROW_BITS-1:0];
  end

  // ==========================================================================
  // Bank sleep
  // ==========================================================================
  // A bank stays awake while it holds a live entry, holds the offered
  // replay, or holds N or N + 1, unless every bank is put to sleep. Waking
  // one flit ahead keeps the wake cycle free of accesses, as the RAM wrapper
  // requires.

  seq_t next_seq_d;
  seq_t oldest_seq_d;
  seq_t live_count_d;
  logic rep_valid_d;
  seq_t rep_seq_d;
  bank_t oldest_bank_d;
  bank_t next_bank_d;
  bank_t after_bank_d;
  bank_t rep_bank_d;
  logic [BANKS-1:0] awake_d;

  assign next_seq_d = clear ? '0 : next_seq + seq_t'(write_issue);
  assign oldest_seq_d = clear ? '0 : oldest_after;
  assign live_count_d = next_seq_d - oldest_seq_d;
  assign rep_valid_d = !clear && (read_issue || (rep_valid_q && !rep_taken));
  assign rep_seq_d = read_issue ? read_seq : rep_seq_q;

  assign oldest_bank_d = bank_of(oldest_seq_d);
  assign next_bank_d = bank_of(next_seq_d);
  assign after_bank_d = bank_of(next_seq_d + seq_t'(1));
  assign rep_bank_d = bank_of(rep_seq_d);

  for (genvar b = 0; b < BANKS; b++) begin : g_awake
    logic [INDEX_BITS-1:0] bank_start;
    logic                  live;

    assign bank_start = INDEX_BITS'(b * BANK_ROWS) - oldest_seq_d[INDEX_BITS-1:0];
    assign live = live_count_d != '0 &&
        (seq_t'(bank_start) < live_count_d || oldest_bank_d == bank_t'(b));
    assign awake_d[b] = live || next_bank_d == bank_t'(b) || after_bank_d == bank_t'(b) ||
        (rep_valid_d && rep_bank_d == bank_t'(b));
  end

  // A reset can wake bank 0 in its last cycle, so every bank counts as just
  // woken in the first cycle after reset and new flits wait one cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      sleep   <= SLEEP_RESET;
      sleep_q <= '1;
    end else begin
      sleep   <= ~awake_d | {BANKS{sleep_all}};
      sleep_q <= sleep;
    end
  end

  assign bank_sleep = sleep;

  // ==========================================================================
  // Events
  // ==========================================================================

  assign go_back_event = !clear && restart;
  assign protocol_event = !clear && peer_valid_q && !ack_ok;

endmodule
