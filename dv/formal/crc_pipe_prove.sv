// ============================================================================
// crc_pipe_prove.sv : CRC pipeline against the bitwise CRC-64
// ============================================================================

module crc_pipe_prove
  import jj_pkg::*;
  import jj_tables_pkg::*;
(
    input logic        clk,
    input logic        rst,
    input logic        in_valid,
    input logic [10:0] position_init,
    input logic        zero_span_init
);

  localparam logic [63:0] POLY = 64'h42F0E1EBA9EA3693;
  localparam int unsigned SEGMENT_BITS = CRC_SPAN_BITS / 32;

  // ==========================================================================
  // Bitwise reference
  // ==========================================================================
  // The register of the specified polynomial, one bit per step, evaluated at
  // elaboration. A set bit at span position p enters the register as POLY
  // and is then stepped with zero input once for each later bit, so its
  // column is the register stepped back from the last bit.

  function automatic crc_t crc_step(input crc_t crc, input logic data);
    return (data ^ crc[63]) ? ({crc[62:0], 1'b0} ^ POLY) : {crc[62:0], 1'b0};
  endfunction

  // Order of span bit p in the stream: bytes from 0, each MSB first
  function automatic int order_of(input int position);
    return (position / 8) * 8 + 7 - (position % 8);
  endfunction

  typedef crc_t column_table_t[CRC_SPAN_BITS];

  function automatic column_table_t crc_columns();
    column_table_t by_order;
    column_table_t by_position;
    by_order[CRC_SPAN_BITS-1] = POLY;
    for (int order = CRC_SPAN_BITS - 2; order >= 0; order--) begin
      by_order[order] = crc_step(by_order[order+1], 1'b0);
    end
    for (int position = 0; position < CRC_SPAN_BITS; position++) begin
      by_position[position] = by_order[order_of(position)];
    end
    return by_position;
  endfunction

  function automatic crc_t crc_of_zero_span();
    crc_t crc;
    crc = '1;
    for (int order = 0; order < CRC_SPAN_BITS; order++) begin
      crc = crc_step(crc, 1'b0);
    end
    return ~crc;
  endfunction

  // Catalogue check value of the reference, "123456789"
  function automatic crc_t crc_of_check_string();
    logic [71:0] text;
    crc_t        crc;
    text = "123456789";
    crc  = '1;
    for (int index = 71; index >= 0; index--) begin
      crc = crc_step(crc, text[index]);
    end
    return ~crc;
  endfunction

  localparam column_table_t REF_COLUMN = crc_columns();
  localparam crc_t REF_ZERO = crc_of_zero_span();
  localparam crc_t REF_CHECK = crc_of_check_string();

  if (REF_CHECK != 64'h62EC59E3F1A4F00A) begin : g_check_value
    $error("bitwise reference misses the catalogue check value");
  end

  // The design's row table and zero value against the reference, checked
  // in full at elaboration
  function automatic logic tables_match();
    for (int position = 0; position < CRC_SPAN_BITS; position++) begin
      for (int bit_index = 0; bit_index < CRC_BITS; bit_index++) begin
        if (CRC_ROW[bit_index][position] != REF_COLUMN[position][bit_index]) begin
          return 1'b0;
        end
      end
    end
    return CRC_ZERO == REF_ZERO;
  endfunction

  if (!tables_match()) begin : g_tables
    $error("CRC row table differs from the bitwise reference");
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // The span is zero or one set bit at a symbolic position, held for the
  // whole trace. The position is any bit of the first 61-bit segment or the
  // first or last bit of any segment, which reaches every segment and group
  // of the tree. A position anywhere in the span leaves the solver
  // undecided within the time limit.

  logic [             10:0] position;
  logic                     zero_span;

  logic [CRC_SPAN_BITS-1:0] span;
  logic                     out_valid;
  crc_t                     out_crc;
  logic [              2:0] stage_en;
  logic                     started = 1'b0;

  for (genvar index = 0; index < CRC_SPAN_BITS; index++) begin : g_span
    assign span[index] = !zero_span && position == 11'(index);
  end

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

  always_comb begin
    assume (32'(position) < CRC_SPAN_BITS);
    assume (position < 11'(SEGMENT_BITS) || position % 11'(SEGMENT_BITS) == '0 ||
            position % 11'(SEGMENT_BITS) == 11'(SEGMENT_BITS - 1));
    if (!started) begin
      assume (rst);
    end
  end

  jj_crc_pipe u_crc_pipe (
      .clk      (clk),
      .rst      (rst),
      .scan_en  (1'b0),
      .in_valid (in_valid),
      .in_span  (span),
      .in_side  (1'b0),
      .stage_en (stage_en),
      .out_valid(out_valid),
      .out_span (),
      .out_side (),
      .out_crc  (out_crc)
  );

  // ==========================================================================
  // Property
  // ==========================================================================

  // Each stage gate is open in every cycle in which its stage loads a flit,
  // and each stage loads one cycle after the stage ahead of it, so no gate
  // closes while its stage holds a flit that the next stage has not taken
  logic [2:0] stage_en_q;

  always_ff @(posedge clk) begin
    stage_en_q <= stage_en;
  end

  always_comb begin
    if (started && out_valid) begin
      crc_matches : assert (out_crc == crc_flit(FLIT_BITS'(span)));
    end
    if (started) begin
      gate_open_on_load : assert ((stage_en & ~u_crc_pipe.stage_open) == '0);
      stage_follows : assert (rst || stage_en[2:1] == stage_en_q[1:0]);
    end
  end

endmodule
