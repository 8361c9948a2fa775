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
    parameter int unsigned BANK_WORDS  = 64,
    parameter int unsigned ADDR_BITS   = 6,
    parameter int unsigned INDEX_BITS  = 8,
    parameter int unsigned SKID_DEPTH  = 4
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        clear,
    input logic                        valid,
    input logic                        ready,
    input payload_t                    payload,
    input logic                        wr_valid,
    input seq_t                        wr_seq,
    input payload_t                    wr_payload,
    input seq_t                        release_seq,
    input seq_t                        read_seq,
    input seq_t                        ack,
    input logic     [   FILL_BITS-1:0] occupied,
    input logic     [2*SKID_DEPTH-1:0] skid_valid,
    input logic     [  INDEX_BITS-1:0] skid_index  [2*SKID_DEPTH],
    input logic     [             1:0] drain,
    input logic     [             1:0] write_direct,
    input logic     [             1:0] to_skid,
    input logic     [             1:0] park_q,
    input logic     [             1:0] blocked,
    input logic     [             1:0] read_half,
    input logic                        read_second,
    input logic                        read_first,
    input logic                        follow_q,
    input logic                        direct,
    input logic     [       DEPTH-1:0] present,
    input logic     [       BANKS-1:0] bank_sleep,
    input logic     [       BANKS-1:0] sleep_prev,
    input logic     [       BANKS-1:0] bank_access,
    input logic     [       BANKS-1:0] bank_we,
    input logic     [   ADDR_BITS-1:0] bank_addr   [       BANKS],
    input logic                        sleep_all
);

  localparam int unsigned SKIDS = 2 * SKID_DEPTH;

  typedef logic [INDEX_BITS-1:0] index_t;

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

  // A read and an arrival at read_seq meet only where the reads follow it
  direct_with_read :
  assert property (direct && read_first |-> follow_q);

  // ==========================================================================
  // Ports and skid
  // ==========================================================================

  // One access per half, and a skid entry is never overwritten
  for (genvar half = 0; half < 2; half++) begin : g_half
    logic full;

    assign full = &skid_valid[half*SKID_DEPTH+:SKID_DEPTH];

    half_single_access :
    assert property (read_half[half] |-> !drain[half] && !write_direct[half]);

    drain_or_write :
    assert property (!(drain[half] && write_direct[half]));

    skid_room :
    assert property (to_skid[half] |-> !full || drain[half]);

    // The parked entry was clocked on the announcement
    park_announced :
    assert property (to_skid[half] |-> park_q[half]);

    blocked_only_full :
    assert property (blocked[half] |-> full);
  end

  // Every skid entry holds a stored flit of its own half, once
  logic skid_twice;

  always_comb begin
    skid_twice = 1'b0;
    for (int a = 0; a < SKIDS; a++) begin
      for (int b = a + 1; b < SKIDS; b++) begin
        if (skid_valid[a] && skid_valid[b] && skid_index[a] == skid_index[b]) begin
          skid_twice = 1'b1;
        end
      end
    end
  end

  skid_unique :
  assert property (!skid_twice);

  for (genvar entry = 0; entry < SKIDS; entry++) begin : g_entry
    localparam int unsigned HALF = entry / SKID_DEPTH;

    skid_stored :
    assert property (skid_valid[entry] |-> present[skid_index[entry]]);

    skid_own_half :
    assert property (skid_valid[entry] |-> 32'(skid_index[entry][0]) == HALF);
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  // Bank sleep. A skid entry is marked present, so it counts as held.
  logic [BANKS-1:0] holding;

  always_comb begin
    holding = '0;
    for (int i = 0; i < DEPTH; i++) begin
      holding[((i>>1)>>ADDR_BITS)*2+(i%2)] |= present[i];
    end
  end

  no_sleep_with_flit :
  assert property ((bank_sleep & holding) == '0);

  asleep_after_sleep_all :
  assert property (sleep_all |=> bank_sleep == '1);

  access_awake_twice :
  assert property ((bank_access & (bank_sleep | sleep_prev)) == '0);

  // RAM access rules of every bank, armed with the reset of this unit
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    jj_sram_sp_chk #(
        .WORDS     (BANK_WORDS),
        .ADDR_WIDTH(ADDR_BITS)
    ) u_jj_sram_sp_chk (
        .clk  (clk),
        .rst  (rst),
        .en   (bank_access[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .sleep(bank_sleep[bank])
    );
  end

  // ==========================================================================
  // Release reference
  // ==========================================================================
  // expected counts the releases since the last clear. delivered marks every
  // flit of the window above expected that has arrived and is not yet
  // released, and copy keeps its payload.

  // Arrivals to one half can keep its skid full and hold off its bank reads
  // only as long as the half has free rows, so the bound grows with the half
  // window
  localparam int unsigned PROGRESS_CYCLES = DEPTH / 2 + 8;
  localparam int unsigned STALL_BITS = $clog2(PROGRESS_CYCLES + 1);

  logic                      pop;
  seq_t                      expected;
  index_t                    expected_index;
  logic                      in_window;
  logic     [     DEPTH-1:0] delivered;
  payload_t                  copy            [DEPTH];
  logic                      release_known;
  payload_t                  release_payload;
  logic     [STALL_BITS-1:0] stall;

  assign pop            = valid && ready;
  assign expected_index = index_t'(expected);
  assign in_window      = seq_t'(wr_seq - expected) < seq_t'(DEPTH);

  // A flit can arrive and leave in the same cycle
  always_comb begin
    if (delivered[expected_index]) begin
      release_known   = 1'b1;
      release_payload = copy[expected_index];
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
        delivered[expected_index] <= 1'b0;
      end
      stall <= (delivered[expected_index] && !valid) ? stall + 1'b1 : '0;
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

  // ==========================================================================
  // Release of a run behind a filled hole
  // ==========================================================================
  // A flit that arrives at expected with the next flit already delivered
  // fills a hole. The filling flit must leave in the next cycle and every
  // flit delivered before the fill right after it, one per cycle, while the
  // stream stays ready and no skid holds off a bank read.

  logic             fill;
  logic             run_active;
  logic [DEPTH-1:0] run_held;

  assign fill = wr_valid && wr_seq == expected && !delivered[expected_index] &&
      delivered[index_t'(expected_index + 1'b1)] && ready && blocked == '0;

  // The run goes on while the flit after the one leaving was held at the fill
  always_ff @(posedge clk) begin
    if (clear) begin
      run_active <= 1'b0;
    end else if (fill) begin
      run_active <= 1'b1;
      run_held   <= delivered;
    end else begin
      run_active <= run_active && pop && blocked == '0 && run_held[index_t'(expected_index+1'b1)];
      if (pop) begin
        run_held[expected_index] <= 1'b0;
      end
    end
  end

  release_run_rate :
  assert property (run_active |-> valid);

endmodule

bind jj_reorder_buf jj_reorder_buf_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .FILL_BITS  (QUEUE_BITS + 1),
    .DEPTH      (DEPTH),
    .BANKS      (BANKS),
    .BANK_WORDS (BANK_WORDS),
    .ADDR_BITS  (ADDR_BITS),
    .INDEX_BITS (INDEX_BITS),
    .SKID_DEPTH (SKID_DEPTH)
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
    .skid_index  (skid_index),
    .drain       (drain),
    .write_direct(write_direct),
    .to_skid     (to_skid),
    .park_q      (park_q),
    .blocked     (blocked),
    .read_half   (read_half),
    .read_second (read_second),
    .read_first  (read_first),
    .follow_q    (follow_q),
    .direct      (direct),
    .present     (present),
    .bank_sleep  (bank_sleep),
    .sleep_prev  (sleep_prev),
    .bank_access (bank_access),
    .bank_we     (bank_we),
    .bank_addr   (bank_addr),
    .sleep_all   (sleep_all)
);
