// ============================================================================
// fec_syndrome_prove.sv : FEC syndrome stage against the field
// ============================================================================

module fec_syndrome_prove
  import jj_pkg::*;
(
    input logic       clk,
    input logic       rst,
    input logic       in_valid,
    input logic       word,
    input logic [6:0] symbol,
    input logic [2:0] bit_index
);

  // ==========================================================================
  // Field reference
  // ==========================================================================
  // GF(2^8) with field polynomial 0x11D and primitive element 2. Symbol m of
  // codeword k is flit byte k + 2m and the coefficient of x^(127-m), so one
  // error of value v there gives S0 = v and S1 = v * 2^(127-m).

  function automatic logic [7:0] gf_double(input logic [7:0] operand);
    return operand[7] ? ({operand[6:0], 1'b0} ^ 8'h1D) : {operand[6:0], 1'b0};
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // One set bit of the flit at a symbolic position. The syndrome network is
  // made of AND gates with constants and XOR gates only, so it is linear in
  // the flit, and matching the reference on every single-bit flit matches it
  // on every flit.

  logic [7:0] value;

  assign value = 8'(1) << bit_index;

  flit_t flit;

  always_comb begin
    for (int flit_byte = 0; flit_byte < FLIT_BYTES; flit_byte++) begin
      if (word == 1'(flit_byte % 2) && symbol == 7'(flit_byte / 2)) begin
        flit[8*flit_byte+:8] = value;
      end else begin
        flit[8*flit_byte+:8] = 8'd0;
      end
    end
  end

  // S1 by doubling v once for each power up to 127 - m
  logic [7:0] s1_expect;

  always_comb begin
    logic [7:0] power;
    power     = value;
    s1_expect = 8'd0;
    for (int exponent = 0; exponent < RS_SYMBOLS; exponent++) begin
      if (symbol == 7'(RS_SYMBOLS - 1 - exponent)) begin
        s1_expect = power;
      end
      power = gf_double(power);
    end
  end

  syn_t syn_expect;

  always_comb begin
    for (int codeword = 0; codeword < 2; codeword++) begin
      syn_expect[16*codeword+:8]   = (word == 1'(codeword)) ? value : 8'd0;
      syn_expect[16*codeword+8+:8] = (word == 1'(codeword)) ? s1_expect : 8'd0;
    end
  end

  // ==========================================================================
  // Decoder
  // ==========================================================================

  jj_rx_flit_if rx ();
  jj_dec_flit_if dec ();

  assign rx.valid = in_valid;
  assign rx.flit  = flit;

  jj_fec_dec u_fec_dec (
      .clk                (clk),
      .rst                (rst),
      .scan_en            (1'b0),
      .rx                 (rx),
      .dec                (dec),
      .stage_en           (),
      .corrected_event    (),
      .uncorrectable_event()
  );

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    syndromes_match : assert (u_fec_dec.syndromes == syn_expect);
  end

endmodule
