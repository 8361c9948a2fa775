// ============================================================================
// m167_miter.sv : Power manager against mutant M167 from reset
// ============================================================================

module m167_miter
  import jj_pkg::*;
(
    input logic                 clk,
    input logic                 rst,
    input logic                 started,
    input logic [          2:0] state,
    input logic                 train_fresh,
    input logic [MAX_LANES-1:0] tx_train,
    input logic                 tx_flits,
    input logic                 tx_switch_arm,
    input logic                 lanes_on,
    input logic                 lanes_held,
    input logic [          2:0] clean_width,
    input logic [          2:0] mutant_width,
    input logic [          2:0] clean_width_next,
    input logic [          2:0] mutant_width_next,
    input logic [          2:0] clean_register,
    input logic [          2:0] mutant_register,
    input logic                 clean_pending,
    input logic                 mutant_pending,
    input logic [          2:0] clean_target,
    input logic [          2:0] mutant_target
);

  // Link state code
  localparam logic [2:0] DISABLED = 3'd0;

  // Compared below, so left out of pairs.svh
  localparam string UNPAIRED = {
    "tx_width tx_width_next u_power_mgr.u_width_ctl.tx_width u_power_mgr.u_width_ctl.fresh_pending ",
    "u_power_mgr.u_width_ctl.auto_target"
  };

  // ==========================================================================
  // Window after a reset
  // ==========================================================================
  // The window runs from a reset cycle up to the first fresh training. Only
  // in it can a sequence end find fresh_pending set in the mutant copy alone,
  // which then loads SW_WIDTH as the transmit width. The fresh training
  // loads SW_WIDTH in both copies, and auto_target follows the transmit
  // width one cycle later.

  logic open = 1'b1;
  logic open_q = 1'b1;

  always_ff @(posedge clk) begin
    if (rst) begin
      open <= 1'b1;
    end else if (train_fresh) begin
      open <= 1'b0;
    end
    open_q <= open;
  end

  always_comb begin
    if (!started) begin
      assert (open && open_q);
    end
  end

  // ==========================================================================
  // Comparison
  // ==========================================================================
  // Inside the window lane transmit, the only reader of the transmit width,
  // has every lane disabled, trains none and sends no flit (task lane). No
  // lane is held for the end of a training sequence either, which the
  // induction needs to keep the lanes off.

  always_comb begin
    if (started && open) begin
      assert (state == DISABLED);
      assert (!lanes_on && tx_train == '0 && !tx_flits && !tx_switch_arm);
      assert (!lanes_held);
    end
    if (started && !open) begin
      assert (clean_width == mutant_width);
      assert (clean_width_next == mutant_width_next);
      assert (clean_register == mutant_register);
      assert (clean_pending == mutant_pending);
    end
    if (started && !open && !open_q) begin
      assert (clean_target == mutant_target);
    end
  end

endmodule

bind power_mgr_pair m167_miter u_miter (
    .clk              (clk),
    .rst              (rst),
    .started          (started),
    .state            (u_clean.u_power_mgr.state),
    .train_fresh      (u_clean.u_power_mgr.train_fresh),
    .tx_train         (u_clean.tx_train),
    .tx_flits         (u_clean.tx_flits),
    .tx_switch_arm    (u_clean.tx_switch_arm),
    .lanes_on         (u_clean.phy_tx_lane_en != '0),
    .lanes_held       (u_clean.u_power_mgr.tx_sequence_train != '0),
    .clean_width      (u_clean.tx_width),
    .mutant_width     (u_mutant.tx_width),
    .clean_width_next (u_clean.tx_width_next),
    .mutant_width_next(u_mutant.tx_width_next),
    .clean_register   (u_clean.u_power_mgr.u_width_ctl.tx_width),
    .mutant_register  (u_mutant.u_power_mgr.u_width_ctl.tx_width),
    .clean_pending    (u_clean.u_power_mgr.u_width_ctl.fresh_pending),
    .mutant_pending   (u_mutant.u_power_mgr.u_width_ctl.fresh_pending),
    .clean_target     (u_clean.u_power_mgr.u_width_ctl.auto_target),
    .mutant_target    (u_mutant.u_power_mgr.u_width_ctl.auto_target)
);

// The mutant copy takes the mutated width control
config m167_config;
  design power_mgr_pair;
  instance power_mgr_pair.u_mutant.u_power_mgr.u_width_ctl use jj_width_ctl_mutant;
endconfig
