// ============================================================================
// m105_miter.sv : Power manager against a mutated training control
// ============================================================================

module m105_miter (
    input logic       started,
    input logic [2:0] state,
    input logic       training,
    input logic       clean_live,
    input logic       mutant_live
);

  // Link state codes
  localparam logic [2:0] DISABLED = 3'd0;
  localparam logic [2:0] TRAIN = 3'd1;

  // Compared below, so left out of pairs.svh
  localparam string UNPAIRED = "u_power_mgr.u_train_ctl.trained_live";

  // ==========================================================================
  // trained_live
  // ==========================================================================
  // trained_live is compared outside DISABLED and outside TRAIN with training
  // high. Only its clear differs in the mutants of this miter (M105 and
  // M129), and the power manager leaves DISABLED only into TRAIN with
  // training high, which loads it in both copies.

  always_comb begin
    if (started && state != DISABLED && !(state == TRAIN && training)) begin
      assert (clean_live == mutant_live);
    end
  end

endmodule

bind power_mgr_pair m105_miter u_miter (
    .started    (started),
    .state      (u_clean.u_power_mgr.state),
    .training   (u_clean.u_power_mgr.training),
    .clean_live (u_clean.u_power_mgr.u_train_ctl.trained_live),
    .mutant_live(u_mutant.u_power_mgr.u_train_ctl.trained_live)
);

// The mutant copy takes the mutated training control
config m105_config;
  design power_mgr_pair;
  instance power_mgr_pair.u_mutant.u_power_mgr.u_train_ctl use jj_train_ctl_mutant;
endconfig
