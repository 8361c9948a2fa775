// ============================================================================
// jj_lane_tx_chk.sv : Lane transmit assertions
// ============================================================================

module jj_lane_tx_chk
  import jj_pkg::*;
#(
    parameter  int unsigned LANES      = 16,
    localparam int unsigned FIFO_DEPTH = lane_fifo_depth(LANES)
) (
    input logic                              clk,
    input logic                              rst,
    input logic                              link_down,
    input logic                              enc_valid,
    input logic   [          STAMP_BITS-1:0] enc_stamp_bits,
    input logic                              enc_pop,
    input logic                              stamp_take,
    input logic                              stamp_data,
    input seq_t                              null_seq,
    input logic                              phy_tx_strobe,
    input logic   [     LANES*WORD_BITS-1:0] phy_tx_data,
    input logic   [$clog2(FIFO_DEPTH+1)-1:0] count,
    input logic                              slot,
    input logic                              flits,
    input logic   [               LANES-1:0] train,
    input width_e                            width,
    input logic                              boundary,
    input logic                              flits_q,
    input width_e                            width_q,
    input width_e                            ctl_width,
    input width_e                            ctl_width_next,
    input logic                              switch_arm,
    input logic                              switch_flit,
    input logic                              tx_switch,
    input logic   [               LANES-1:0] phy_tx_lane_en,
    input logic   [               LANES-1:0] clock_on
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

  default disable iff (!reset_seen || rst);

  function automatic logic [LANE_ID_BITS:0] width_lanes(input width_e code);
    return (LANE_ID_BITS + 1)'(1) << code;
  endfunction

  function automatic logic [LANES-1:0] lane_mask(input width_e code);
    return LANES'((64'(1) << width_lanes(code)) - 1);
  endfunction

  logic armed_q;
  logic switched_q;

  always_ff @(posedge clk) begin
    armed_q <= !rst;
  end

  always_ff @(posedge clk) begin
    if (rst || !switch_arm) begin
      switched_q <= 1'b0;
    end else if (tx_switch) begin
      switched_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Flit FIFO
  // ==========================================================================

  fifo_in_range :
  assert property (32'(count) <= FIFO_DEPTH);

  // The builder issues against credits, so a full FIFO never sees a push
  no_push_when_full :
  assert property (enc_valid && !link_down && 32'(count) == FIFO_DEPTH |-> enc_pop);

  pop_only_from_head :
  assert property (enc_pop |-> count != '0 || enc_valid);

  // Link-down empties the FIFO without pops, because the builder restores
  // all its credits itself, and nulls restart at SEQ 0
  no_pop_in_link_down :
  assert property (link_down |-> !enc_pop && !(stamp_take && stamp_data));

  // A flit taken in link-down would carry the reset state of the scheduler
  no_stamp_in_link_down :
  assert property (link_down |-> !stamp_take);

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

  // A disabled lane's word is undefined, and it is cleared once
  for (genvar lane = 0; lane < LANES; lane++) begin : g_output
    output_holds :
    assert property (!phy_tx_strobe && phy_tx_lane_en[lane] |=> $stable(
        phy_tx_data[lane*WORD_BITS+:WORD_BITS]
    ));
  end

  // ==========================================================================
  // Lane control
  // ==========================================================================

  width_supported :
  assert property (phy_tx_strobe && flits |-> width >= WIDTH_X2 && 32'(width_lanes(
      width
  )) <= LANES);

  // A lane below the width that trains would drop its share of every flit
  no_training_on_flit_lanes :
  assert property (phy_tx_strobe && flits |-> (train & lane_mask(width)) == '0);

  // Outside a switch the power manager shows the width in force
  width_matches_manager :
  assert property (phy_tx_strobe && boundary && flits_q && flits && !(switch_flit && switch_arm) |->
      ctl_width == width_q);

  // A flit word the PHY takes was built by a running lane clock
  flit_lanes_clocked :
  assert property (phy_tx_strobe && flits |-> (lane_mask(
      width
  ) & phy_tx_lane_en & ~clock_on) == '0);

  // Every training word built is taken by the PHY, so a lane leaves its
  // training only after the RESEED word is on the wire
  logic [LANES-1:0] training_word_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      training_word_q <= '0;
    end else if (phy_tx_strobe) begin
      training_word_q <= train & phy_tx_lane_en;
    end
  end

  training_word_taken :
  assert property (phy_tx_strobe |-> (training_word_q & ~phy_tx_lane_en) == '0);

  // The gate closes only after the edge that clears the output word
  for (genvar lane = 0; lane < LANES; lane++) begin : g_gate
    lane_gate_closed_on_zero :
    assert property (!clock_on[lane] |-> phy_tx_data[lane*WORD_BITS+:WORD_BITS] == '0);
  end

  // ==========================================================================
  // Width switch
  // ==========================================================================

  switch_flit_on_boundary :
  assert property (stamp_take && switch_flit && switch_arm |-> boundary);

  switch_to_next_width :
  assert property (stamp_take && switch_flit && switch_arm |-> width == ctl_width_next);

  switch_pulse_follows_take :
  assert property (armed_q |-> tx_switch == $past(stamp_take && switch_flit && switch_arm));

  one_switch_per_arm :
  assert property (tx_switch |-> !switched_q);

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
    .width         (width),
    .boundary      (boundary),
    .flits_q       (flits_q),
    .width_q       (width_q),
    .ctl_width     (ctl.tx_width),
    .ctl_width_next(ctl.tx_width_next),
    .switch_arm    (ctl.tx_switch_arm),
    .switch_flit   (stamp.switch_flit),
    .tx_switch     (ctl.tx_switch),
    .phy_tx_lane_en(phy_tx_lane_en),
    .clock_on      (clock_on)
);
