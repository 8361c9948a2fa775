// ============================================================================
// reorder_buf_prove.sv : Reorder buffer release order and progress
// ============================================================================

module reorder_buf_prove
  import jj_pkg::*;
#(
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic rst,
    input logic link_down,
    input logic sleep_all,
    input logic wr_valid,
    input seq_t wr_seq,
    input logic next_valid,
    input seq_t next_seq,
    input logic ready,
    input seq_t watch_init
);

  localparam int unsigned INDEX_BITS = $clog2(DEPTH);
  // Arrivals to one half keep its skid full and hold off the release read,
  // so the bound grows with the half window
  localparam int unsigned PROGRESS_CYCLES = DEPTH / 2 + 8;
  localparam int unsigned STALL_BITS = $clog2(PROGRESS_CYCLES + 1);

  typedef logic [INDEX_BITS-1:0] index_t;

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

  jj_rob_if rob ();
  jj_local_if status ();
  jj_payload_if stream ();

  // Bit 0 of the payload marks the watched flit, every other bit is zero
  assign rob.wr_valid   = wr_valid;
  assign rob.wr_seq     = wr_seq;
  assign rob.wr_payload = payload_t'(wr_seq == watch);
  assign rob.next_valid = next_valid;
  assign rob.next_seq   = next_seq;
  assign stream.ready   = ready;

  jj_reorder_buf #(
      .DEPTH(DEPTH)
  ) u_rob (
      .clk      (clk),
      .rst      (rst),
      .scan_en  (1'b0),
      .link_down(link_down),
      .sleep_all(sleep_all),
      .store    (rob),
      .status   (status),
      .stream   (stream),
      .bank_en  ()
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  // expected counts the releases since the last clear. written marks every
  // flit inside the window of DEPTH above expected that was delivered and is
  // not yet released.

  logic                  clear;
  logic                  pop;
  seq_t                  expected;
  seq_t                  offset;
  logic                  in_window;
  logic [     DEPTH-1:0] written;
  logic [     DEPTH-1:0] written_next;
  logic                  hole_filled;
  logic                  delivered;
  logic [STALL_BITS-1:0] stall;

  assign clear       = rst || link_down;
  assign pop         = stream.valid && stream.ready;
  assign offset      = wr_seq - expected;
  assign in_window   = offset < seq_t'(DEPTH);
  assign hole_filled = written[index_t'(expected)];
  assign delivered   = hole_filled || (wr_valid && wr_seq == expected);

  always_comb begin
    written_next = written;
    if (wr_valid && in_window) begin
      written_next[index_t'(wr_seq)] = 1'b1;
    end
    if (pop) begin
      written_next[index_t'(expected)] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      expected <= '0;
      written  <= '0;
      stall    <= '0;
    end else begin
      expected <= expected + seq_t'(pop);
      written  <= written_next;
      stall    <= (hole_filled && !stream.valid) ? stall + 1'b1 : '0;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Reset in the first cycle. The RX checker announces each flit in the
  // cycle before its write, outside reset and link-down, and datapath sleep
  // comes only with nothing held.

  logic announced;

  always_ff @(posedge clk) begin
    announced <= next_valid && !clear;
  end

  seq_t announced_seq;

  always_ff @(posedge clk) begin
    announced_seq <= next_seq;
  end

  always_ff @(posedge clk) begin
    if (!started) begin
      assume (rst);
    end
    if (wr_valid) begin
      assume (announced && announced_seq == wr_seq);
    end
    if (sleep_all) begin
      assume (written == '0 && !wr_valid && !next_valid);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (started && !clear) begin
      // Released in sequence order, once, and only after delivery
      if (pop) begin
        assert (stream.payload[0] == (expected == watch));
        assert (delivered);
      end
      assert (status.ack == expected - 1'b1);

      // Progress once the oldest flit is delivered
      assert (stall < STALL_BITS'(PROGRESS_CYCLES));
    end
  end

endmodule
