// ============================================================================
// jj_crc_pipe_chk.sv : Stage enable assertions for jj_crc_pipe
// ============================================================================

module jj_crc_pipe_chk
  import jj_pkg::*;
  import jj_tables_pkg::*;
(
    input logic                     clk,
    input logic                     rst,
    input logic                     in_valid,
    input logic [CRC_SPAN_BITS-1:0] in_span,
    input logic [              2:0] stage_en,
    input logic [              2:0] stage_open,
    input logic                     out_valid,
    input crc_t                     out_crc
);

  // Set one cycle after reset, so $past never looks into reset
  logic armed_q;

  always_ff @(posedge clk) begin
    armed_q <= !rst;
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
  enables_known :
  assert property (!$isunknown({in_valid, stage_en, out_valid}));

  no_enable_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> stage_en == '0);

  first_stage_takes_input :
  assert property (stage_en[0] == in_valid);

  stages_follow :
  assert property (armed_q |-> stage_en[2:1] == $past(stage_en[1:0]));

  output_follows :
  assert property (armed_q |-> out_valid == $past(stage_en[2]));

  // Stage clock gates
  gates_known :
  assert property (!$isunknown(stage_open));

  gate_open_on_load :
  assert property ((stage_en & ~stage_open) == '0);

  gate_enable_registered :
  assert property (armed_q |-> stage_open[2:1] == $past(stage_en[1:0]));

  // Result, three cycles after its span. The row table is proved against
  // the bitwise CRC-64 by make formal.
  crc_t span_crc;

  assign span_crc = CRC_ZERO ^ crc_linear(in_span);

  crc_matches :
  assert property (out_valid |-> out_crc == $past(span_crc, 3));

  crc_known :
  assert property (out_valid |-> !$isunknown(out_crc));

endmodule

bind jj_crc_pipe jj_crc_pipe_chk u_jj_crc_pipe_chk (
    .clk       (clk),
    .rst       (rst),
    .in_valid  (in_valid),
    .in_span   (in_span),
    .stage_en  (stage_en),
    .stage_open(stage_open),
    .out_valid (out_valid),
    .out_crc   (out_crc)
);
