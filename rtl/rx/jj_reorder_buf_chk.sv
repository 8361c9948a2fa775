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
    parameter int unsigned INDEX_BITS  = 8
) (
    input logic                     clk,
    input logic                     rst,
    input logic                     clear,
    input logic                     valid,
    input logic                     ready,
    input payload_t                 payload,
    input logic                     wr_valid,
    input seq_t                     wr_seq,
    input payload_t                 wr_payload,
    input seq_t                     release_seq,
    input seq_t                     read_seq,
    input seq_t                     ack,
    input logic     [FILL_BITS-1:0] occupied,
    input logic     [          1:0] skid_valid,
    input logic     [          1:0] drain,
    input logic     [          1:0] write_direct,
    input logic     [          1:0] to_skid,
    input logic     [          1:0] read_half,
    input logic                     read_second,
    input logic                     read_first,
    input logic                     direct,
    input logic     [    DEPTH-1:0] present,
    input logic     [    BANKS-1:0] bank_sleep,
    input logic     [    BANKS-1:0] sleep_prev,
    input logic     [    BANKS-1:0] bank_access,
    input logic                     sleep_all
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

endmodule

bind jj_reorder_buf jj_reorder_buf_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .FILL_BITS  (QUEUE_BITS + 1),
    .DEPTH      (DEPTH),
    .BANKS      (BANKS),
    .ADDR_BITS  (ADDR_BITS),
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
    .release_seq (release_seq),
    .read_seq    (read_seq),
    .ack         (status.ack),
    .occupied    (occupied),
    .skid_valid  (skid_valid),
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
