// ============================================================================
// rs_enc_prove.sv : RS encoder against the symbol-wise parity register
// ============================================================================

module rs_enc_prove
  import jj_pkg::*;
  import jj_tables_pkg::*;
(
    input logic        clk,
    input logic        rst,
    input logic        in_valid,
    input logic [10:0] position_init,
    input logic        zero_span_init
);

  // ==========================================================================
  // Symbol-wise reference
  // ==========================================================================
  // The parity register of g(x) = x^2 + 3x + 2 over GF(2^8) with field
  // polynomial 0x11D, fed the 126 data symbols of one codeword in order and
  // evaluated at elaboration. Symbol m of codeword k is flit byte k + 2m.

  localparam int unsigned DATA_SYMBOLS = 126;

  typedef logic [PAR_BITS-1:0] column_table_t[RS_SPAN_BITS];

  function automatic logic [7:0] gf_double(input logic [7:0] value);
    return value[7] ? ({value[6:0], 1'b0} ^ 8'h1D) : {value[6:0], 1'b0};
  endfunction

  // One step of the parity register, {x^0, x^1} bytes, with data symbol in
  function automatic logic [15:0] parity_step(input logic [15:0] parity, input logic [7:0] data);
    logic [7:0] feedback;
    feedback = data ^ parity[7:0];
    return {gf_double(feedback), parity[15:8] ^ gf_double(feedback) ^ feedback};
  endfunction

  // Column of span bit p: parity bytes 252 + k (x^1) and 254 + k (x^0). A
  // symbol fed at position m is followed by 125 - m zero symbols, so the
  // columns are found by stepping back from the last data symbol.
  function automatic column_table_t parity_columns();
    column_table_t columns;
    logic [15:0] parity;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      parity = parity_step(16'h0000, 8'(1 << bit_index));
      for (int symbol = DATA_SYMBOLS - 1; symbol >= 0; symbol--) begin
        for (int codeword = 0; codeword < 2; codeword++) begin
          int position;
          position = (2 * symbol + codeword) * 8 + bit_index;
          columns[position] = '0;
          columns[position][8*codeword+:8] = parity[7:0];
          columns[position][16+8*codeword+:8] = parity[15:8];
        end
        parity = parity_step(parity, 8'h00);
      end
    end
    return columns;
  endfunction

  localparam column_table_t REF_COLUMN = parity_columns();

  function automatic logic tables_match();
    for (int position = 0; position < RS_SPAN_BITS; position++) begin
      for (int bit_index = 0; bit_index < PAR_BITS; bit_index++) begin
        if (PAR_ROW[bit_index][position] != REF_COLUMN[position][bit_index]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  if (!tables_match()) begin : g_tables
    $error("RS parity row table differs from the parity register");
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // The span is zero or one set bit at a symbolic position, held for the
  // whole trace. The parity is linear in the span, so the columns fix it.

  logic  [            10:0] position;
  logic                     zero_span;
  logic  [RS_SPAN_BITS-1:0] span;
  logic                     out_valid;
  flit_t                    out_flit;
  logic                     en;
  logic                     started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Taken in the first step and held
  always_ff @(posedge clk) begin
    if (!started) begin
      position  <= position_init;
      zero_span <= zero_span_init;
    end
  end

  for (genvar index = 0; index < RS_SPAN_BITS; index++) begin : g_span
    assign span[index] = !zero_span && position == 11'(index);
  end

  always_comb begin
    assume (32'(position) < RS_SPAN_BITS);
    if (!started) begin
      assume (rst);
    end
  end

  jj_rs_enc u_rs_enc (
      .clk      (clk),
      .rst      (rst),
      .scan_en  (1'b0),
      .in_valid (in_valid),
      .in_span  (span),
      .en       (en),
      .out_valid(out_valid),
      .out_flit (out_flit)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (started && out_valid) begin
      parity_matches : assert (out_flit[FLIT_BITS-1:RS_SPAN_BITS] == rs_parity(span));
      data_unchanged : assert (out_flit[RS_SPAN_BITS-1:0] == span);
    end
    if (started) begin
      enable_on_load : assert (en == (in_valid && !rst));
      gate_open_on_load : assert (!en || u_rs_enc.stage_open);
    end
  end

endmodule
