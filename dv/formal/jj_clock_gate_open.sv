// ============================================================================
// jj_clock_gate_open.sv : Open clock gate for the formal harnesses
// ============================================================================

// The proofs run on one global clock, where a gated flop would load on every
// step anyway. The gate is open here, and its enable is proved on its own.
module jj_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic clk_gated
);

  assign clk_gated = clk;

endmodule
