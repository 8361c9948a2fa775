// ============================================================================
// jj_reset_sync.sv : Reset synchronizer, asynchronous assert
// ============================================================================

module jj_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst
);

  if (STAGES < 2 || STAGES > 3) begin : g_stages_check
    $error("jj_reset_sync supports two or three stages");
  end

  // The only asynchronous flops of the design. Every other flop takes rst
  // synchronously, so the release must reach them as a clean edge of clk.
  (* async_reg = "true" *) logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      chain <= '1;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b0};
    end
  end

  assign rst = chain[STAGES-1];

endmodule
