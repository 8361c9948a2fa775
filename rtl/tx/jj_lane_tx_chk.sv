// ============================================================================
// jj_lane_tx_chk.sv : Lane transmit assertions
// ============================================================================

module jj_lane_tx_chk
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   link_down,
    input logic                                   enc_valid,
    input logic   [               STAMP_BITS-1:0] enc_stamp_bits,
    input logic                                   enc_pop,
    input logic                                   stamp_take,
    input logic                                   stamp_data,
    input seq_t                                   null_seq,
    input logic                                   phy_tx_strobe,
    input logic   [          LANES*WORD_BITS-1:0] phy_tx_data,
    input logic   [$clog2(LANE_FIFO_DEPTH+1)-1:0] count,
    input logic                                   slot,
    input logic                                   flits,
    input logic   [                    LANES-1:0] train,
    input width_e                                 width
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  function automatic logic [LANE_ID_BITS:0] width_lanes(input width_e code);
    return (LANE_ID_BITS + 1)'(1) << code;
  endfunction

  // ==========================================================================
  // Flit FIFO
  // ==========================================================================

  fifo_in_range :
  assert property (32'(count) <= LANE_FIFO_DEPTH);

  // The builder issues against credits, so a full FIFO never sees a push
  no_push_when_full :
  assert property (enc_valid && !link_down && 32'(count) == LANE_FIFO_DEPTH |-> enc_pop);

  pop_only_from_head :
  assert property (enc_pop |-> count != '0 || enc_valid);

  // Link-down empties the FIFO without pops, because the builder restores
  // its LANE_FIFO_DEPTH credits itself, and nulls restart at SEQ 0
  no_pop_in_link_down :
  assert property (link_down |-> !enc_pop && !(stamp_take && stamp_data));

  emptied_by_link_down :
  assert property ($past(link_down) |-> count == '0 && null_seq == '0);

  builder_fields_zero :
  assert property (enc_valid |-> enc_stamp_bits == '0);

  // ==========================================================================
  // Stamp and strobe
  // ==========================================================================

  take_on_strobe :
  assert property (stamp_take |-> phy_tx_strobe && slot);

  pop_with_take :
  assert property (enc_pop |-> stamp_take);

  output_holds :
  assert property (!phy_tx_strobe |=> $stable(phy_tx_data));

  // ==========================================================================
  // Lane control
  // ==========================================================================

  width_supported :
  assert property (phy_tx_strobe && flits |-> width >= WIDTH_X2 && 32'(width_lanes(
      width
  )) <= LANES);

  // A lane below the width that trains would drop its share of every flit
  no_training_on_flit_lanes :
  assert property (phy_tx_strobe && flits |-> (train & LANES'((64'(1) << width_lanes(
      width
  )) - 1)) == '0);

endmodule

bind jj_lane_tx jj_lane_tx_chk #(
    .LANES(LANES)
) u_jj_lane_tx_chk (
    .clk           (clk),
    .rst           (rst),
    .link_down     (link_down),
    .enc_valid     (enc.valid),
    .enc_stamp_bits(enc.flit[HDR_LSB+:STAMP_BITS]),
    .enc_pop       (enc.pop),
    .stamp_take    (stamp.take),
    .stamp_data    (stamp.data),
    .null_seq      (null_seq),
    .phy_tx_strobe (phy_tx_strobe),
    .phy_tx_data   (phy_tx_data),
    .count         (count),
    .slot          (slot),
    .flits         (flits),
    .train         (train),
    .width         (width)
);
