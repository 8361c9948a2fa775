// ============================================================================
// jj_sram_sp_chk.sv : Access rule assertions for jj_sram_sp
// ============================================================================

// The wrapper has no reset, so the checker is not bound to it. Each unit
// that owns banks instantiates one per bank from its own bound checker,
// with the reset of that unit.
module jj_sram_sp_chk #(
    parameter int WORDS      = 64,
    parameter int ADDR_WIDTH = 6
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  en,
    input logic                  we,
    input logic [ADDR_WIDTH-1:0] addr,
    input logic                  sleep
);

  default clocking @(posedge clk);
  endclocking

  // Armed by the first reset, because flops start from random values
  /* verilator lint_off PROCASSINIT */ logic reset_seen = 1'b0;  // Checker flag, never synthesized
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end

  default disable iff (!reset_seen || rst);

  // Access rules
  enable_known :
  assert property (!$isunknown(en));

  access_known :
  assert property (en |-> !$isunknown({we, addr}));

  address_in_range :
  assert property (en |-> (32'(addr) < WORDS));

  no_access_asleep :
  assert property (sleep |-> !en);

  sleep_idle_change :
  assert property ($changed(sleep) |-> !en);

endmodule
