// ============================================================================
// fec_outcome_prove.sv : FEC pipeline around abstracted syndromes and locate
// ============================================================================

module fec_outcome_prove
  import jj_pkg::*;
(
    input logic  clk,
    input logic  rst,
    input logic  in_valid,
    input flit_t in_flit
);

  localparam int unsigned CODEWORDS = 2;
  localparam int unsigned PIPE_CYCLES = 2;

  // The syndrome network and the locate outputs are cut in the .sby script,
  // so they are free here. fec_syndrome and fec_locate prove them, and this
  // proof covers the registers and the correction around them.

  // ==========================================================================
  // Decoder
  // ==========================================================================

  jj_rx_flit_if rx ();
  jj_dec_flit_if dec ();

  assign rx.valid = in_valid;
  assign rx.flit  = in_flit;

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

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // ==========================================================================
  // Reference
  // ==========================================================================
  // The syndromes and flit of the cycle of arrival and the locate outputs of
  // the cycle after, which the correction must apply to that flit. A
  // codeword is uncorrectable when it is neither free of errors nor a single
  // error (Interface Specification, section 3.5).

  flit_t                      flit_q     [PIPE_CYCLES];
  syn_t                       syndromes_q[PIPE_CYCLES];
  logic  [CODEWORDS-1:0]      single_q;
  logic  [CODEWORDS-1:0]      free_q;
  logic  [CODEWORDS-1:0][6:0] symbol_q;

  always_ff @(posedge clk) begin
    flit_q[0]      <= in_flit;
    syndromes_q[0] <= u_fec_dec.syndromes;
    flit_q[1]      <= flit_q[0];
    syndromes_q[1] <= syndromes_q[0];
    single_q       <= u_fec_dec.single_error;
    free_q         <= u_fec_dec.error_free;
    symbol_q       <= u_fec_dec.error_symbol;
  end

  logic  expect_uncorrectable;
  flit_t expect_flit;

  always_comb begin
    expect_uncorrectable = |(~single_q & ~free_q);
    expect_flit          = flit_q[1];
    for (int word = 0; word < CODEWORDS; word++) begin
      for (int symbol = 0; symbol < RS_SYMBOLS; symbol++) begin
        if (single_q[word] && symbol_q[word] == 7'(symbol)) begin
          expect_flit[8*(word+2*symbol)+:8] ^= syndromes_q[1][16*word+:8];
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A flit leaves two cycles after it arrives. A clean null bypasses the
  // engines and is not compared here.

  always_comb begin
    if (started && dec.valid && !dec.null_flit) begin
      outcome_corrected : assert (dec.corrected == single_q);
      outcome_uncorrectable : assert (dec.uncorrectable == expect_uncorrectable);
      outcome_flit : assert (dec.flit == expect_flit);
    end
  end

endmodule
