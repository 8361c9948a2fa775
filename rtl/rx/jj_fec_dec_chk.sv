// ============================================================================
// jj_fec_dec_chk.sv : Stage enable and event assertions for jj_fec_dec
// ============================================================================

module jj_fec_dec_chk
  import jj_pkg::*;
(
    input logic        clk,
    input logic        rst,
    input logic        rx_valid,
    input flit_t       rx_flit,
    input flit_t       dec_flit,
    input logic        dec_valid,
    input logic        dec_null,
    input hdr_t        dec_hdr,
    input logic  [1:0] corrected,
    input logic        uncorrectable,
    input logic  [1:0] stage_en,
    input logic  [1:0] corrected_event,
    input logic        uncorrectable_event,
    input logic        correct_open,
    input logic        crc_take
);

  localparam int unsigned PIPE_CYCLES = 2;

  logic [1:0] settled_q;
  logic [1:0] arrived_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      settled_q <= '0;
      arrived_q <= '0;
    end else begin
      settled_q <= (settled_q == 2'(PIPE_CYCLES)) ? settled_q : settled_q + 2'd1;
      arrived_q <= {arrived_q[0], rx_valid};
    end
  end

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

  // Enables
  controls_known :
  assert property (!$isunknown(
      {rx_valid, dec_valid, dec_null, corrected, uncorrectable, stage_en}
  ));

  no_enable_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> stage_en == '0);

  syndrome_stage_on_input :
  assert property (stage_en[0] |-> rx_valid);

  correct_stage_follows :
  assert property (settled_q != '0 |-> stage_en[1] == $past(stage_en[0]));

  // Stage clock gates. The syndrome gate opens on rx_valid itself.
  gates_known :
  assert property (!$isunknown({correct_open, crc_take}));

  correct_gate_open_on_load :
  assert property (stage_en[1] |-> correct_open);

  correct_gate_registered :
  assert property (settled_q != '0 |-> correct_open == $past(stage_en[0]));

  crc_gate_registered :
  assert property (settled_q != '0 |-> crc_take == ($past(stage_en[1]) && !uncorrectable));

  crc_take_exact :
  assert property (crc_take == (dec_valid && !dec_null && !uncorrectable));

  // Each stage register took a leaving flit through its open gate
  syndrome_gate_took_flit :
  assert property (settled_q == 2'(PIPE_CYCLES) && dec_valid && !dec_null |-> $past(rx_valid, 2));

  correct_gate_took_flit :
  assert property (settled_q == 2'(PIPE_CYCLES) && dec_valid && !dec_null |-> $past(correct_open));

  // Order and latency, nulls included
  fixed_latency :
  assert property (settled_q == 2'(PIPE_CYCLES) |-> dec_valid == arrived_q[1]);

  bypass_matches_enable :
  assert property (settled_q == 2'(PIPE_CYCLES) |-> (dec_valid && !dec_null) == $past(stage_en[1]));

  // Events
  null_without_events :
  assert property (dec_null |-> dec_valid && corrected == '0 && !uncorrectable);

  events_with_flit :
  assert property ((corrected != '0 || uncorrectable) |-> dec_valid);

  events_match :
  assert property (corrected_event == corrected && uncorrectable_event == uncorrectable);

  // Outcome of each codeword from the syndromes of the flit two cycles
  // earlier, as the syndrome table of the Interface Specification, section
  // 3.5, defines it. The header of a clean null is not compared.
  flit_t       flit_q               [PIPE_CYCLES];
  syn_t        arrived_syndromes;
  logic  [1:0] expect_corrected;
  logic        expect_uncorrectable;
  flit_t       expect_flit;

  always_ff @(posedge clk) begin
    flit_q[0] <= rx_flit;
    flit_q[1] <= flit_q[0];
  end

  always_comb begin
    arrived_syndromes = rs_syndromes(flit_q[PIPE_CYCLES-1]);
    expect_corrected = '0;
    expect_uncorrectable = 1'b0;
    expect_flit = flit_q[PIPE_CYCLES-1];
    for (int word = 0; word < 2; word++) begin
      logic [7:0] s0;
      logic [7:0] s1;
      logic [8:0] distance;
      s0 = arrived_syndromes[16*word+:8];
      s1 = arrived_syndromes[16*word+8+:8];
      distance = 9'(gf_log(s1)) - 9'(gf_log(s0));
      if (gf_log(s1) < gf_log(s0)) begin
        distance = distance + 9'd255;
      end
      if (s0 != 8'd0 && s1 != 8'd0 && distance <= 9'd127) begin
        expect_corrected[word] = 1'b1;
        expect_flit[8*(word+2*(127-32'(distance)))+:8] ^= s0;
      end else if (s0 != 8'd0 || s1 != 8'd0) begin
        expect_uncorrectable = 1'b1;
      end
    end
  end

  outcome_flags :
  assert property (settled_q == 2'(PIPE_CYCLES) && dec_valid && !dec_null |->
      corrected == expect_corrected && uncorrectable == expect_uncorrectable);

  outcome_flit :
  assert property (settled_q == 2'(PIPE_CYCLES) && dec_valid && !dec_null && !uncorrectable |->
      dec_flit == expect_flit);

  header_known :
  assert property (dec_valid |-> !$isunknown(dec_hdr));

endmodule

bind jj_fec_dec jj_fec_dec_chk u_jj_fec_dec_chk (
    .clk                (clk),
    .rst                (rst),
    .rx_valid           (rx.valid),
    .rx_flit            (rx.flit),
    .dec_flit           (dec.flit),
    .dec_valid          (dec.valid),
    .dec_null           (dec.null_flit),
    .dec_hdr            (dec.flit[HDR_BITS-1:0]),
    .corrected          (dec.corrected),
    .uncorrectable      (dec.uncorrectable),
    .stage_en           (engine_en),
    .corrected_event    (corrected_event),
    .uncorrectable_event(uncorrectable_event),
    .correct_open       (syn_engine_q),
    .crc_take           (dec.crc_take)
);
