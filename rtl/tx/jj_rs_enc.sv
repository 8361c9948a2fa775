// ============================================================================
// jj_rs_enc.sv : RS(128,126) parity for both codewords
// ============================================================================

module jj_rs_enc
  import jj_pkg::*;
  import jj_tables_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic scan_en,

    // Flit bits 2015:0, header, payload and CRC. in_valid must come straight
    // from a register, because it opens the stage clock.
    input logic                    in_valid,
    input logic [RS_SPAN_BITS-1:0] in_span,

    // Stage loads a flit in this cycle
    output logic en,

    output logic  out_valid,
    output flit_t out_flit
);

  // ==========================================================================
  // Parity network
  // ==========================================================================
  // Each parity bit is the sum of 32 segment parities of 63 bits. Both levels
  // sit in the one stage, so the only register is after the sum.

  localparam int unsigned SEGMENTS = 32;
  localparam int unsigned SEGMENT_BITS = RS_SPAN_BITS / SEGMENTS;

  logic [    PAR_BITS-1:0][SEGMENTS-1:0] segment;
  par_t                                  parity;
  logic                                  valid_q;
  logic [RS_SPAN_BITS-1:0]               span_q;
  par_t                                  parity_q;
  logic                                  stage_open;
  logic                                  stage_clk;

  always_comb begin
    for (int bit_index = 0; bit_index < PAR_BITS; bit_index++) begin
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        segment[bit_index][seg] = ^(in_span[seg*SEGMENT_BITS+:SEGMENT_BITS] &
                                    PAR_ROW[bit_index][seg*SEGMENT_BITS+:SEGMENT_BITS]);
      end
      parity[bit_index] = ^segment[bit_index];
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  assign en = !rst && in_valid;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
    end
  end

  // A reset cycle with a valid still loads the stage, which carries no
  // control state
  assign stage_open = in_valid;

  jj_clock_gate u_gate (
      .clk      (clk),
      .en       (stage_open),
      .test_en  (scan_en),
      .clk_gated(stage_clk)
  );

  always_ff @(posedge stage_clk) begin
    span_q   <= in_span;
    parity_q <= parity;
  end

  assign out_valid = valid_q;
  assign out_flit  = {parity_q, span_q};

endmodule
