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

  // The wrapper has no reset port, and its enclosing unit holds it asleep
  // in reset, so the first sleep arms the checker. A bank that is awake out
  // of reset is checked from its first sleep on.
  /* verilator lint_off PROCASSINIT */ logic armed = 1'b0;  // Checker flag, never synthesized
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (sleep) begin
      armed <= 1'b1;
    end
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
