// ============================================================================
// jj_sync.sv : Multi-flop level synchronizer
// ============================================================================

module jj_sync #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input  logic             clk,
    input  logic             rst,
    input  logic [WIDTH-1:0] data_in,
    output logic [WIDTH-1:0] data_out
);

  if (STAGES < 2) begin : g_stages_check
    $error("jj_sync needs at least two stages");
  end

  // Each bit is synchronized on its own, so a bus must be Gray coded or held
  // stable until the far side has sampled it.
  (* async_reg = "true" *) logic [WIDTH-1:0] stage[STAGES];

  always_ff @(posedge clk) begin
    if (rst) begin
      stage <= '{default: '0};
    end else begin
      stage[0] <= data_in;
      for (int index = 1; index < STAGES; index++) begin
        stage[index] <= stage[index-1];
      end
    end
  end

  assign data_out = stage[STAGES-1];

endmodule
