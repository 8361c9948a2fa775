// ============================================================================
// jj_ctl_arb_chk.sv : CONTROL arbiter assertions
// ============================================================================

module jj_ctl_arb_chk
  import jj_pkg::*;
#(
    parameter int unsigned SOURCES = 8
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    clear,
    input logic      [SOURCES-1:0] done,
    input logic      [SOURCES-1:0] eligible,
    input logic                    pick_valid,
    input logic                    req_valid,
    input ctl_type_e               req_type,
    input logic                    req_again,
    input logic                    req_ready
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

  one_done :
  assert property (disable iff (!reset_seen || rst || !armed_q) $onehot0(done));

  done_with_stamp :
  assert property (disable iff (!reset_seen || rst || !armed_q) done != '0 |-> req_valid && req_ready);

  stamp_has_source :
  assert property (disable iff (!reset_seen || rst || clear || !armed_q) req_valid && req_ready |-> done != '0);

  // The arrival order has no cycle, so an eligible request is always picked
  pick_when_eligible :
  assert property (disable iff (!reset_seen || rst || !armed_q) eligible != '0 |-> pick_valid);

  // Only a loaded IDLE_ACK repeats, and it is still loaded after its stamp
  again_only_idle_ack :
  assert property (disable iff (!reset_seen || rst || !armed_q) req_again |-> req_valid && req_type == CTL_IDLE_ACK);

  again_kept :
  assert property (disable iff (!reset_seen || rst || clear || !armed_q) $past(
      !clear && req_valid && req_ready && req_again
  ) |-> req_valid && req_type == CTL_IDLE_ACK);

endmodule

bind jj_ctl_arb jj_ctl_arb_chk #(
    .SOURCES(SOURCES)
) u_jj_ctl_arb_chk (
    .clk       (clk),
    .rst       (rst),
    .clear     (clear),
    .done      (done),
    .eligible  (eligible),
    .pick_valid(pick_valid),
    .req_valid (req_valid),
    .req_type  (req_type),
    .req_again (req_again),
    .req_ready (req_ready)
);
