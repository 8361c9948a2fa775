// ============================================================================
// m138_sram.sv : RAM wrapper with its row free while disabled
// ============================================================================

module m138_sram
  import jj_pkg::*;
#(
    parameter  int unsigned WIDTH    = PAYLOAD_BITS,
    localparam int unsigned ROW_BITS = $clog2(BANK_ROWS)
) (
    input logic                clk,
    input logic                en,
    input logic                we,
    input logic [ROW_BITS-1:0] clean_addr,
    input logic [ROW_BITS-1:0] mutant_addr,
    input logic [   WIDTH-1:0] wdata,
    input logic                sleep
);

  logic [WIDTH-1:0] clean_rdata;
  logic [WIDTH-1:0] mutant_rdata;
  logic             started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // ==========================================================================
  // Both copies
  // ==========================================================================

  jj_sram_sp #(
      .WORDS(BANK_ROWS),
      .WIDTH(WIDTH)
  ) u_clean_row (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (clean_addr),
      .wdata(wdata),
      .rdata(clean_rdata),
      .sleep(sleep)
  );

  jj_sram_sp #(
      .WORDS(BANK_ROWS),
      .WIDTH(WIDTH)
  ) u_mutant_row (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (mutant_addr),
      .wdata(wdata),
      .rdata(mutant_rdata),
      .sleep(sleep)
  );

  // ==========================================================================
  // Comparison
  // ==========================================================================
  // The RAM has no reset, so the two copies start from equal contents. The
  // rows differ only while the bank is disabled, as in the retry controller
  // with M138. The copies hold a memory, which pairs.svh cannot compare, so
  // they are named apart from the miters and compared here. The proof runs at a reduced WIDTH, because with a 1,920-bit
  // word it was still in elaboration after 16 minutes.

  always_comb begin
    if (en) begin
      assume (clean_addr == mutant_addr);
    end
    if (!started) begin
      for (int i = 0; i < BANK_ROWS; i++) begin
        assume (u_clean_row.g_slice[0].memory[i] == u_mutant_row.g_slice[0].memory[i]);
      end
      assume (u_clean_row.g_slice[0].slice_read == u_mutant_row.g_slice[0].slice_read);
`ifndef SYNTHESIS
      assume (u_clean_row.word_kept == u_mutant_row.word_kept);
      assume (u_clean_row.read_kept == u_mutant_row.read_kept);
`endif
    end
  end

`ifdef SYNTHESIS
  always_comb begin
    assert (clean_rdata == mutant_rdata);
  end
`else
  // The model returns X while no written word was read, so the data is
  // compared only while read_kept is high
  always_comb begin
    assert (u_clean_row.read_kept == u_mutant_row.read_kept);
    if (u_clean_row.read_kept) begin
      assert (clean_rdata == mutant_rdata);
    end
  end
`endif

  // ==========================================================================
  // Register pairs
  // ==========================================================================

  always_comb begin
    for (int i = 0; i < BANK_ROWS; i++) begin
      assert (u_clean_row.g_slice[0].memory[i] == u_mutant_row.g_slice[0].memory[i]);
    end
    assert (u_clean_row.g_slice[0].slice_read == u_mutant_row.g_slice[0].slice_read);
`ifndef SYNTHESIS
    assert (u_clean_row.word_kept == u_mutant_row.word_kept);
`endif
  end

endmodule
