// ============================================================================
// fec_dec_prove.sv : FEC decoder against the syndrome outcome table
// ============================================================================

module fec_dec_prove
  import jj_pkg::*;
  import jj_tables_pkg::*;
#(
    parameter logic MODE = 1'b0
) (
    input logic       clk,
    input logic       rst,
    input logic       in_valid,
    input logic       word_init,
    input logic [6:0] symbol_init,
    input logic [7:0] value_init,
    input logic [7:0] parity_init[4]
);

  // ==========================================================================
  // Field and syndrome reference
  // ==========================================================================
  // GF(2^8) with field polynomial 0x11D and primitive element 2, stepped one
  // bit at a time at elaboration. S0 = c(1) and S1 = c(2), and symbol m of
  // codeword k is flit byte k + 2m, the coefficient of x^(127-m).

  function automatic logic [7:0] gf_double(input logic [7:0] value);
    return value[7] ? ({value[6:0], 1'b0} ^ 8'h1D) : {value[6:0], 1'b0};
  endfunction

  function automatic logic [7:0] gf_times(input logic [7:0] value, input int power);
    logic [7:0] result;
    result = value;
    for (int step = 0; step < power; step++) begin
      result = gf_double(result);
    end
    return result;
  endfunction

  function automatic logic tables_match();
    logic [7:0] power;
    power = 8'h01;
    for (int exponent = 0; exponent < 255; exponent++) begin
      if (GF_EXP[exponent] != power || GF_LOG[power] != 8'(exponent)) begin
        return 1'b0;
      end
      power = gf_double(power);
    end
    for (int position = 0; position < FLIT_BITS; position++) begin
      int         flit_byte;
      int         word;
      logic [7:0] value;
      logic [7:0] s1;
      flit_byte = position / 8;
      word      = flit_byte % 2;
      value     = 8'(1 << (position % 8));
      s1        = gf_times(value, RS_SYMBOLS - 1 - flit_byte / 2);
      for (int bit_index = 0; bit_index < SYN_BITS; bit_index++) begin
        logic expected;
        if (bit_index / 16 != word) begin
          expected = 1'b0;
        end else if (bit_index % 16 < 8) begin
          expected = value[bit_index%8];
        end else begin
          expected = s1[bit_index%8];
        end
        if (SYN_ROW[bit_index][position] != expected) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  if (!tables_match()) begin : g_tables
    $error("field or syndrome tables differ from the reference");
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // MODE 0: the zero codeword with one symbol error of any value, zero
  // included, at a symbolic symbol of either codeword. MODE 1: the zero
  // codeword with free parity bytes 252 to 255. Symbols 126 and 127 give
  // S0 = a + b and S1 = 2a + b, so every syndrome pair of both codewords
  // is reached. Everything is held for the whole trace.

  logic started = 1'b0;
  logic mode;

  assign mode = MODE;
  logic       word;
  logic [6:0] symbol;
  logic [7:0] value;
  logic [7:0] parity [4];

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!started) begin
      word   <= word_init;
      symbol <= symbol_init;
      value  <= value_init;
      parity <= parity_init;
    end
  end

  flit_t flit;

  always_comb begin
    flit = '0;
    if (!mode) begin
      for (int index = 0; index < RS_SYMBOLS; index++) begin
        if (symbol == 7'(index)) begin
          flit[8*(2*index+32'(word))+:8] = value;
        end
      end
    end else begin
      for (int index = 0; index < 4; index++) begin
        flit[8*(252+index)+:8] = parity[index];
      end
    end
  end

  // Outcome of each codeword in mode 1, from the syndrome table of the
  // Interface Specification, section 3.5
  logic  [1:0] expect_corrected;
  logic        expect_uncorrectable;
  flit_t       expect_flit;

  always_comb begin
    expect_corrected     = '0;
    expect_uncorrectable = 1'b0;
    expect_flit          = flit;
    for (int codeword = 0; codeword < 2; codeword++) begin
      logic [7:0] a;
      logic [7:0] b;
      logic [7:0] s0;
      logic [7:0] s1;
      logic [8:0] distance;
      a = parity[codeword];
      b = parity[2+codeword];
      s0 = a ^ b;
      s1 = gf_double(a) ^ b;
      distance = (9'(GF_LOG[s1]) + 9'd255 - 9'(GF_LOG[s0])) % 9'd255;
      if (s0 != 8'd0 && s1 != 8'd0 && distance <= 9'd127) begin
        expect_corrected[codeword] = 1'b1;
        for (int index = 0; index < RS_SYMBOLS; index++) begin
          if (distance == 9'(127 - index)) begin
            expect_flit[8*(2*index+codeword)+:8] = flit[8*(2*index+codeword)+:8] ^ s0;
          end
        end
      end else if (s0 != 8'd0 || s1 != 8'd0) begin
        expect_uncorrectable = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Decoder
  // ==========================================================================

  jj_rx_flit_if rx ();
  jj_dec_flit_if dec ();

  logic [1:0] stage_en;

  assign rx.valid = in_valid;
  assign rx.flit  = flit;

  jj_fec_dec u_fec_dec (
      .clk                (clk),
      .rst                (rst),
      .rx                 (rx),
      .dec                (dec),
      .stage_en           (stage_en),
      .corrected_event    (),
      .uncorrectable_event()
  );

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (started && dec.valid) begin
      never_null : assert (!dec.null_flit);
      if (!mode) begin
        single_error_corrected : assert (dec.flit == '0);
        single_error_counted : assert (dec.corrected == ((value != 8'd0) ? 2'(1 << word) : 2'd0));
        single_error_correctable : assert (!dec.uncorrectable);
      end else begin
        outcome_corrected : assert (dec.corrected == expect_corrected);
        outcome_uncorrectable : assert (dec.uncorrectable == expect_uncorrectable);
        outcome_flit : assert (dec.flit == expect_flit);
      end
    end
  end

endmodule
