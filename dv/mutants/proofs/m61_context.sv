// ============================================================================
// m61_context.sv : start_ok of the width control after a reset
// ============================================================================

module m61_context (
    input logic clk,
    input logic rst,
    input logic start_ok
);

  logic rst_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_q <= rst;
  end

  always_comb begin
    if (rst_q) begin
      assert (!start_ok);
    end
  end

endmodule

bind jj_power_mgr m61_context u_m61_context (
    .clk     (clk),
    .rst     (rst),
    .start_ok(width_start_ok)
);
