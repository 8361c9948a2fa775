// ============================================================================
// jj_crc_pipe.sv : Three-stage flit CRC-64 engine
// ============================================================================

module jj_crc_pipe
  import jj_pkg::*;
  import jj_tables_pkg::*;
#(
    parameter int unsigned SIDE_BITS = 1
) (
    input logic clk,
    input logic rst,

    // Flit bits 1951:0 in, with side data carried alongside
    input logic                     in_valid,
    input logic [CRC_SPAN_BITS-1:0] in_span,
    input logic [    SIDE_BITS-1:0] in_side,

    // Stage n loads a flit in this cycle
    output logic [2:0] stage_en,

    output logic                     out_valid,
    output logic [CRC_SPAN_BITS-1:0] out_span,
    output logic [    SIDE_BITS-1:0] out_side,
    output crc_t                     out_crc
);

  // ==========================================================================
  // Tree shape
  // ==========================================================================
  // Stage 1 reduces 32 segments of 61 bits per CRC bit, stage 2 folds them to
  // 4 group parities and stage 3 to the CRC bit with the affine constant.

  localparam int unsigned SEGMENTS = 32;
  localparam int unsigned SEGMENT_BITS = CRC_SPAN_BITS / SEGMENTS;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_SEGMENTS = SEGMENTS / GROUPS;
  localparam int unsigned STAGES = 3;

  logic [  STAGES-1:0]                    valid_q;
  logic [CRC_BITS-1:0][     SEGMENTS-1:0] segment_q;
  logic [CRC_BITS-1:0][       GROUPS-1:0] group_q;
  crc_t                                   crc_q;
  logic [  STAGES-1:0][CRC_SPAN_BITS-1:0] span_q;
  logic [  STAGES-1:0][    SIDE_BITS-1:0] side_q;

  // ==========================================================================
  // Stage valids and enables
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  assign stage_en = rst ? '0 : {valid_q[1:0], in_valid};

  // ==========================================================================
  // Stage 1: segment parities
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (stage_en[0]) begin
      for (int bit_index = 0; bit_index < CRC_BITS; bit_index++) begin
        for (int segment = 0; segment < SEGMENTS; segment++) begin
          segment_q[bit_index][segment] <= ^(in_span[segment*SEGMENT_BITS+:SEGMENT_BITS] &
                                              CRC_ROW[bit_index][segment*SEGMENT_BITS+:SEGMENT_BITS]);
        end
      end
      span_q[0] <= in_span;
      side_q[0] <= in_side;
    end
  end

  // ==========================================================================
  // Stage 2: group parities
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (stage_en[1]) begin
      for (int bit_index = 0; bit_index < CRC_BITS; bit_index++) begin
        for (int group = 0; group < GROUPS; group++) begin
          group_q[bit_index][group] <= ^segment_q[bit_index][group*GROUP_SEGMENTS+:GROUP_SEGMENTS];
        end
      end
      span_q[1] <= span_q[0];
      side_q[1] <= side_q[0];
    end
  end

  // ==========================================================================
  // Stage 3: CRC bits
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (stage_en[2]) begin
      for (int bit_index = 0; bit_index < CRC_BITS; bit_index++) begin
        crc_q[bit_index] <= CRC_ZERO[bit_index] ^ (^group_q[bit_index]);
      end
      span_q[2] <= span_q[1];
      side_q[2] <= side_q[1];
    end
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_span  = span_q[STAGES-1];
  assign out_side  = side_q[STAGES-1];
  assign out_crc   = crc_q;

endmodule
