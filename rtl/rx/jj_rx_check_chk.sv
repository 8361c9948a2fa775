// ============================================================================
// jj_rx_check_chk.sv : Assertions for the RX checker
// ============================================================================

module jj_rx_check_chk
  import jj_pkg::*;
#(
    parameter int unsigned DEPTH = 256
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   clear,
    input logic [            2:0] crc_stage_en,
    input logic                   req_valid,
    input logic                   req_ready,
    input logic                   req_go_back,
    input seq_t                   req_seq,
    input logic                   wr_valid,
    input seq_t                   wr_seq,
    input seq_t                   rel_seq,
    input seq_t                   high,
    input logic [$clog2(DEPTH):0] missing,
    input logic [  MAX_HOLES-1:0] hole_valid,
    input seq_t                   hole_seq         [MAX_HOLES],
    input logic                   forward,
    input logic                   fill,
    input seq_t                   fill_seq,
    input logic                   trigger,
    input logic                   arrive,
    input logic                   trusted,
    input logic                   dec_uncorrectable,
    input logic                   dec_valid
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

  // CRC stages
  stage_one_follows :
  assert property (crc_stage_en[1] |-> $past(crc_stage_en[0]));

  stage_two_follows :
  assert property (crc_stage_en[2] |-> $past(crc_stage_en[1]));

  uncorrectable_skips_crc :
  assert property (dec_valid && dec_uncorrectable |-> !crc_stage_en[0]);

  // Request handshake
  request_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      req_go_back
  ) && $stable(
      req_seq
  ));

  // No selective request for a hole that is filled or untracked as it loads
  filled_request_dropped :
  assert property ((!req_valid || req_ready) && fill |=> !(req_valid && !req_go_back && req_seq == $past(
      fill_seq
  )));

  go_back_drops_requests :
  assert property ((!req_valid || req_ready) && trigger |=> !(req_valid && !req_go_back));

  // Sequence window
  release_single_step :
  assert property (!$past(clear) |-> rel_seq == $past(rel_seq) || rel_seq == $past(rel_seq) + 1'b1);

  frontier_in_window :
  assert property (32'(seq_t'(high - rel_seq)) <= DEPTH);

  high_cleared :
  assert property ($past(clear) |-> high == '0);

  missing_below_frontier :
  assert property (32'(missing) <= 32'(seq_t'(high - rel_seq)));

  write_in_window :
  assert property (wr_valid |-> 32'(seq_t'(wr_seq - rel_seq)) < DEPTH);

  forward_trusted :
  assert property (forward |-> arrive && trusted);

  // Only a flit that passed its CRC check is stored or released
  write_trusted :
  assert property (wr_valid |-> $past(arrive && trusted));

  // Hole table
  for (genvar i = 0; i < MAX_HOLES; i++) begin : g_hole
    hole_below_frontier :
    assert property (hole_valid[i] |-> seq_t'(hole_seq[i] - rel_seq) < seq_t'(high - rel_seq));

    for (genvar j = i + 1; j < MAX_HOLES; j++) begin : g_pair
      holes_distinct :
      assert property (hole_valid[i] && hole_valid[j] |-> hole_seq[i] != hole_seq[j]);
    end
  end

endmodule

bind jj_rx_check jj_rx_check_chk #(
    .DEPTH(DEPTH)
) u_jj_rx_check_chk (
    .clk              (clk),
    .rst              (rst),
    .clear            (clear),
    .crc_stage_en     (crc_stage_en),
    .req_valid        (request.req_valid),
    .req_ready        (request.req_ready),
    .req_go_back      (request.req_go_back),
    .req_seq          (request.req_seq),
    .wr_valid         (rob.wr_valid),
    .wr_seq           (rob.wr_seq),
    .rel_seq          (rob.rel_seq),
    .high             (high),
    .missing          (missing),
    .hole_valid       (hole_valid),
    .hole_seq         (hole_seq),
    .forward          (forward),
    .fill             (fill),
    .fill_seq         (hdr.seq),
    .trigger          (trigger),
    .arrive           (arrive),
    .trusted          (trusted),
    .dec_uncorrectable(dec.uncorrectable),
    .dec_valid        (dec.valid)
);
