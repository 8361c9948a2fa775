// ============================================================================
// jj_rs_enc_chk.sv : Enable assertions for jj_rs_enc
// ============================================================================

module jj_rs_enc_chk
  import jj_pkg::*;
(
    input logic                     clk,
    input logic                     rst,
    input logic                     in_valid,
    input logic  [RS_SPAN_BITS-1:0] in_span,
    input logic                     en,
    input logic                     stage_open,
    input logic                     out_valid,
    input flit_t                    out_flit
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

  default disable iff (!reset_seen || rst); enable_known :
  assert property (!$isunknown({in_valid, en, stage_open, out_valid}));

  enable_on_input :
  assert property (en == in_valid);

  no_enable_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> !en);

  output_follows :
  assert property (armed_q |-> out_valid == $past(en));

  gate_open_on_load :
  assert property (en |-> stage_open);

  // Parity of the span one cycle earlier, data passed unchanged. The row
  // table is proved against the parity register by make formal. The flit is
  // formed outside $past, which Verilator refuses to sample a function call
  // in under coverage.
  flit_t expected_flit;

  assign expected_flit = {rs_parity(in_span), in_span};

  parity_matches :
  assert property (armed_q && out_valid |-> out_flit == $past(expected_flit));

  flit_known :
  assert property (out_valid |-> !$isunknown(out_flit));

endmodule

bind jj_rs_enc jj_rs_enc_chk u_jj_rs_enc_chk (
    .clk       (clk),
    .rst       (rst),
    .in_valid  (in_valid),
    .in_span   (in_span),
    .en        (en),
    .stage_open(stage_open),
    .out_valid (out_valid),
    .out_flit  (out_flit)
);
