// ============================================================================
// jj_regs_chk.sv : Interrupt and counter assertions
// ============================================================================

module jj_regs_chk #(
    parameter int unsigned INT_BITS = 14
) (
    input logic                clk,
    input logic                rst,
    input logic [INT_BITS-1:0] int_status,
    input logic [INT_BITS-1:0] int_enable,
    input logic [INT_BITS-1:0] int_event,
    input logic                irq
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

  /* verilator lint_off PROCASSINIT */ logic armed_q = 1'b0;  // Checker flag, never synthesized
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    armed_q <= !rst;
  end

  irq_follows_status :
  assert property (disable iff (!reset_seen || rst || !armed_q) armed_q |-> irq == |(int_status & int_enable));

  event_sets_status :
  assert property (disable iff (!reset_seen || rst || !armed_q) armed_q && $past(
      !rst
  ) |-> ($past(
      int_event
  ) & ~int_status) == '0);

  irq_low_after_reset :
  assert property (reset_seen && $past(reset_seen && rst) |-> !irq && int_status == '0);

endmodule

bind jj_regs jj_regs_chk #(
    .INT_BITS(INT_BITS)
) u_jj_regs_chk (
    .clk       (clk),
    .rst       (rst),
    .int_status(int_status),
    .int_enable(int_enable),
    .int_event (int_event),
    .irq       (irq)
);
