// ============================================================================
// jj_sram_sp_chk.sv : Access rule assertions for jj_sram_sp
// ============================================================================

module jj_sram_sp_chk #(
    parameter int WORDS      = 64,
    parameter int ADDR_WIDTH = 6
) (
    input logic                  clk,
    input logic                  en,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] addr,
    input logic                  sleep
);

  // The first edge is skipped because flops with synchronous reset still
  // hold their initial values there. The wrapper has no reset port, so the
  // flag starts from a declaration value.
  /* verilator lint_off PROCASSINIT */ logic armed = 1'b0;  // Checker flag, never synthesized
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    armed <= 1'b1;
  end

  default clocking @(posedge clk);
  endclocking

  // Access rules
  enable_known :
  assert property (disable iff (!armed) !$isunknown(en));

  access_known :
  assert property (disable iff (!armed) en |-> !$isunknown({we, addr}));

  address_in_range :
  assert property (disable iff (!armed) en |-> (32'(addr) < WORDS));

  no_access_asleep :
  assert property (disable iff (!armed) sleep |-> !en);

  sleep_idle_change :
  assert property (disable iff (!armed) $changed(sleep) |-> !en);

endmodule

bind jj_sram_sp jj_sram_sp_chk #(
    .WORDS     (WORDS),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_jj_sram_sp_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .sleep(sleep)
);
