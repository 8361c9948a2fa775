// ============================================================================
// asap7_icg_model.v : Latch and AND model of the ASAP7 ICG cell
// ============================================================================

// The Liberty model gives the latch as a statetable, which Yosys drops when
// it reads the cell functions, so the gate-level runs take this model.
module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);

  reg enable_latched;

  always @(CLK or ENA or SE) begin
    if (!CLK) begin
      enable_latched = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_latched;

endmodule
