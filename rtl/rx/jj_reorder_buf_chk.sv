// ============================================================================
// jj_reorder_buf_chk.sv : Assertions for the reorder buffer
// ============================================================================

module jj_reorder_buf_chk
  import jj_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned FILL_BITS   = 3,
    parameter int unsigned DEPTH       = 256,
    parameter int unsigned BANKS       = 4,
    parameter int unsigned ADDR_BITS   = 6,
    parameter int unsigned BANK_BITS   = 2,
    parameter int unsigned INDEX_BITS  = 8
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      clear,
    input logic                      valid,
    input logic                      ready,
    input payload_t                  payload,
    input logic                      wr_valid,
    input seq_t                      wr_seq,
    input payload_t                  wr_payload,
    input logic                      next_valid,
    input seq_t                      next_seq,
    input logic                      stored,
    input seq_t                      release_seq,
    input seq_t                      read_seq,
    input seq_t                      ack,
    input logic     [ FILL_BITS-1:0] occupied,
    input logic     [ FILL_BITS-1:0] queue_count,
    input logic     [           1:0] return_count,
    input logic                      return_first,
    input payload_t                  half_data   [2],
    input logic     [           1:0] skid_valid,
    input logic     [INDEX_BITS-1:0] skid_index  [2],
    input payload_t                  skid_payload[2],
    input logic     [           1:0] drain,
    input logic     [           1:0] write_direct,
    input logic     [           1:0] to_skid,
    input logic     [           1:0] read_half,
    input logic                      read_second,
    input logic                      read_first,
    input logic                      direct,
    input logic     [     DEPTH-1:0] present,
    input logic     [     BANKS-1:0] bank_sleep,
    input logic     [     BANKS-1:0] sleep_prev,
    input logic     [     BANKS-1:0] bank_access,
    input logic                      sleep_all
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

  default disable iff (!reset_seen || clear);

  // Stream handshake
  stream_held :
  assert property (valid && !ready |=> valid && $stable(payload));

  // Queue and read pointer
  queue_bounded :
  assert property (32'(occupied) <= QUEUE_DEPTH);

  read_ahead_bounded :
  assert property (32'(seq_t'(read_seq - release_seq)) <= QUEUE_DEPTH);

  ack_below_release :
  assert property (ack == release_seq - 1'b1);

  // Release in sequence order, at most one flit per cycle
  release_in_order :
  assert property (!$past(
      clear
  ) |-> release_seq == $past(
      release_seq
  ) || release_seq == $past(
      release_seq
  ) + 1'b1);

  pair_needs_first :
  assert property (read_second |-> read_first);

  direct_excludes_read :
  assert property (direct |-> !read_first);

  // One access per half, and a skid is never overwritten
  for (genvar half = 0; half < 2; half++) begin : g_half
    half_single_access :
    assert property (read_half[half] |-> !drain[half] && !write_direct[half] && !skid_valid[half]);

    skid_free :
    assert property (to_skid[half] |-> !skid_valid[half] || drain[half]);
  end

  // Bank sleep. A skid entry is marked present, so it counts as held.
  logic [BANKS-1:0] holding;

  always_comb begin
    holding = '0;
    for (int i = 0; i < DEPTH; i++) begin
      holding[((i>>1)>>ADDR_BITS)*2+(i%2)] |= present[i];
    end
  end

  // ==========================================================================
  // Release reference
  // ==========================================================================
  // expected counts the releases since the last clear. delivered marks every
  // flit of the window above expected that has arrived and is not yet
  // released, and copy keeps its payload.

  // Arrivals to one half keep its skid full and hold off the release read,
  // so the bound grows with the half window
  localparam int unsigned PROGRESS_CYCLES = DEPTH / 2 + 8;
  localparam int unsigned STALL_BITS = $clog2(PROGRESS_CYCLES + 1);

  typedef logic [INDEX_BITS-1:0] index_t;

  logic                      pop;
  seq_t                      expected;
  logic                      in_window;
  logic     [     DEPTH-1:0] delivered;
  payload_t                  copy            [DEPTH];
  logic                      release_known;
  payload_t                  release_payload;
  logic     [STALL_BITS-1:0] stall;

  assign pop       = valid && ready;
  assign in_window = seq_t'(wr_seq - expected) < seq_t'(DEPTH);

  // A flit can arrive and leave in the same cycle
  always_comb begin
    if (delivered[index_t'(expected)]) begin
      release_known   = 1'b1;
      release_payload = copy[index_t'(expected)];
    end else begin
      release_known   = wr_valid && wr_seq == expected;
      release_payload = wr_payload;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      expected  <= '0;
      delivered <= '0;
      stall     <= '0;
    end else begin
      expected <= expected + seq_t'(pop);
      if (wr_valid && in_window && !delivered[index_t'(wr_seq)]) begin
        delivered[index_t'(wr_seq)] <= 1'b1;
        copy[index_t'(wr_seq)]      <= wr_payload;
      end
      if (pop) begin
        delivered[index_t'(expected)] <= 1'b0;
      end
      stall <= (delivered[index_t'(expected)] && !valid) ? stall + 1'b1 : '0;
    end
  end

  // Released in sequence order, once, and never past a hole
  release_delivered :
  assert property (pop |-> release_known);

  release_payload_matches :
  assert property (pop && release_known |-> payload == release_payload);

  ack_follows_releases :
  assert property (ack == expected - 1'b1);

  // Progress once the oldest flit has arrived
  release_progress :
  assert property (32'(stall) < PROGRESS_CYCLES);

  no_sleep_with_flit :
  assert property ((bank_sleep & holding) == '0);

  asleep_after_sleep_all :
  assert property (sleep_all |=> bank_sleep == '1);

  access_awake_twice :
  assert property ((bank_access & (bank_sleep | sleep_prev)) == '0);

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // The reorder proof closes its induction on the same invariants. Flits
  // from R up to the read pointer are in the output queue or returning from
  // a bank, and every other delivered flit is marked present, in its bank or
  // in the skid of its half.

  typedef logic [BANK_BITS-1:0] bank_t;

  function automatic bank_t bank_of(input index_t index);
    return bank_t'(((32'(index) >> 1) >> ADDR_BITS) * 2 + 32'(index[0]));
  endfunction

  logic   [DEPTH-1:0] in_flight;
  logic   [DEPTH-1:0] in_skid;
  logic   [DEPTH-1:0] banked;
  logic   [BANKS-1:0] bank_ready;
  index_t             first_return;
  index_t             second_return;
  logic               announced;
  seq_t               announced_seq;

  assign bank_ready    = ~(bank_sleep | sleep_prev);
  assign first_return  = index_t'(release_seq + seq_t'(queue_count));
  assign second_return = first_return + 1'b1;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      in_flight[i] = seq_t'(index_t'(index_t'(i) - index_t'(release_seq))) <
          seq_t'(read_seq - release_seq);
      in_skid[i] = skid_valid[i%2] && skid_index[i%2] == index_t'(i);
    end
  end

  // Rows written since their bank last slept and not read since
  always_ff @(posedge clk) begin
    if (clear) begin
      banked <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (bank_sleep[bank_of(index_t'(i))]) begin
          banked[i] <= 1'b0;
        end
      end
      for (int half = 0; half < 2; half++) begin
        if (drain[half]) begin
          banked[skid_index[half]] <= 1'b1;
        end else if (write_direct[half]) begin
          banked[index_t'(wr_seq)] <= 1'b1;
        end
      end
      if (read_first) begin
        banked[index_t'(read_seq)] <= 1'b0;
      end
      if (read_second) begin
        banked[index_t'(read_seq)+1'b1] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    announced     <= next_valid && !clear;
    announced_seq <= next_seq;
  end

  // Pointers and map
  release_follows :
  assert property (release_seq == expected);

  read_ahead_follows :
  assert property (seq_t'(read_seq - release_seq) == seq_t'(occupied) && return_count != 2'd3);

  written_is_held :
  assert property (delivered == (present | in_flight));

  present_ahead :
  assert property ((present & in_flight) == '0);

  stored_follows :
  assert property (!$past(clear) |-> stored == present[index_t'(announced_seq)]);

  announced_awake :
  assert property (announced && !(announced_seq == read_seq && 32'(occupied) < QUEUE_DEPTH) |->
                   !bank_sleep[bank_of(
      index_t'(announced_seq)
  )]);

  // Skids, banks and read returns
  for (genvar half = 0; half < 2; half++) begin : g_skid
    skid_present :
    assert property (skid_valid[half] |-> present[skid_index[half]] &&
                     skid_index[half][0] == 1'(half) && bank_ready[bank_of(
        skid_index[half]
    )]);

    skid_payload_matches :
    assert property (skid_valid[half] |-> skid_payload[half] == copy[skid_index[half]]);
  end

  bank_holds_present :
  assert property ((present & ~in_skid & ~banked) == '0);

  return_order :
  assert property (return_count != '0 |-> return_first == first_return[0]);

  return_payload_matches :
  assert property (return_count != '0 |-> half_data[return_first] == copy[first_return]);

  second_payload_matches :
  assert property (return_count == 2'd2 |-> half_data[!return_first] == copy[second_return]);

  // Each stalled cycle either takes an arrival into the half of R or moves
  // the release read one step on
  logic [INDEX_BITS:0] free_slots;
  logic [         2:0] steps_left;
  logic                release_bank_ready;

  assign release_bank_ready = bank_ready[bank_of(index_t'(release_seq))];

  always_comb begin
    free_slots = '0;
    for (int j = 0; j < DEPTH / 2; j++) begin
      free_slots = free_slots + (INDEX_BITS + 1)'(!delivered[2*j+32'(release_seq[0])]);
    end
    if (return_count != '0) begin
      steps_left = 3'd1;
    end else if (skid_valid[release_seq[0]]) begin
      steps_left = release_bank_ready ? 3'd3 : 3'd4;
    end else begin
      steps_left = release_bank_ready ? 3'd2 : 3'd3;
    end
  end

  stall_bounded :
  assert property (delivered[index_t'(expected)] && !valid |->
                   32'(stall) + 32'(steps_left) + 32'(free_slots) <= PROGRESS_CYCLES - 2);

endmodule

bind jj_reorder_buf jj_reorder_buf_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .FILL_BITS  (QUEUE_BITS + 1),
    .DEPTH      (DEPTH),
    .BANKS      (BANKS),
    .ADDR_BITS  (ADDR_BITS),
    .BANK_BITS  (BANK_BITS),
    .INDEX_BITS (INDEX_BITS)
) u_jj_reorder_buf_chk (
    .clk         (clk),
    .rst         (rst),
    .clear       (clear),
    .valid       (stream.valid),
    .ready       (stream.ready),
    .payload     (stream.payload),
    .wr_valid    (store.wr_valid),
    .wr_seq      (store.wr_seq),
    .wr_payload  (store.wr_payload),
    .next_valid  (store.next_valid),
    .next_seq    (store.next_seq),
    .stored      (stored_q),
    .release_seq (release_seq),
    .read_seq    (read_seq),
    .ack         (status.ack),
    .occupied    (occupied),
    .queue_count (queue_count),
    .return_count(return_count),
    .return_first(return_first),
    .half_data   (half_data),
    .skid_valid  (skid_valid),
    .skid_index  (skid_index),
    .skid_payload(skid_payload),
    .drain       (drain),
    .write_direct(write_direct),
    .to_skid     (to_skid),
    .read_half   (read_half),
    .read_second (read_second),
    .read_first  (read_first),
    .direct      (direct),
    .present     (present),
    .bank_sleep  (bank_sleep),
    .sleep_prev  (sleep_prev),
    .bank_access (bank_access),
    .sleep_all   (sleep_all)
);
