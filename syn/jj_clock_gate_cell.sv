// ============================================================================
// jj_clock_gate_cell.sv : Clock gate mapped to the ASAP7 ICG cell
// ============================================================================

module jj_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic clk_gated
);

  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(clk_gated)
  );

endmodule
