// ============================================================================
// m110_miter.sv : Power manager against mutant M110 from reset
// ============================================================================

module m110_miter (
    input logic       started,
    input logic       req_valid,
    input logic [3:0] clean_type,
    input logic [3:0] mutant_type,
    input logic       arbiter_valid,
    input logic [3:0] arbiter_clean_type,
    input logic [3:0] arbiter_mutant_type
);

  // Compared below, so left out of pairs.svh
  localparam string UNPAIRED = "req_type u_power_mgr.u_ctl_arb.req_type";

  // ==========================================================================
  // Request type
  // ==========================================================================
  // The request type is compared only while a request is loaded, at the
  // output and in the arbiter, because the message scheduler reads it only
  // then (task sched).

  always_comb begin
    if (started && req_valid) begin
      assert (clean_type == mutant_type);
    end
    if (started && arbiter_valid) begin
      assert (arbiter_clean_type == arbiter_mutant_type);
    end
  end

endmodule

bind power_mgr_pair m110_miter u_miter (
    .started            (started),
    .req_valid          (u_clean.req_valid),
    .clean_type         (u_clean.req_type),
    .mutant_type        (u_mutant.req_type),
    .arbiter_valid      (u_clean.u_power_mgr.u_ctl_arb.req_valid),
    .arbiter_clean_type (u_clean.u_power_mgr.u_ctl_arb.req_type),
    .arbiter_mutant_type(u_mutant.u_power_mgr.u_ctl_arb.req_type)
);

// The mutant copy takes the mutated arbiter
config m110_config;
  design power_mgr_pair;
  instance power_mgr_pair.u_mutant.u_power_mgr.u_ctl_arb use jj_ctl_arb_mutant;
endconfig
