// ============================================================================
// jj_clock_gate.sv : Latch-based integrated clock gate
// ============================================================================

module jj_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic clk_gated
);

  // This latch and AND gate model the integrated clock gate cell. Synthesis
  // and layout read syn/jj_clock_gate_cell.sv in its place, which holds the
  // PDK cell, so no latch of this module reaches a netlist.
  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = en || test_en;
    end
  end

  assign clk_gated = clk && enable_latched;

endmodule
