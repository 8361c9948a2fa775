// ============================================================================
// lane_tx_gate_prove.sv : Lane transmit clock gate enable
// ============================================================================

module lane_tx_gate_prove
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic             clk,
    input logic             rst,
    input logic             link_down,
    input logic             phy_tx_strobe,
    input logic [LANES-1:0] phy_tx_lane_en
);

  // ==========================================================================
  // Lane transmit
  // ==========================================================================
  // The flit, stamp and control interfaces are left undriven, and the word
  // of each lane is cut in the .sby script, so the words are free.

  jj_enc_flit_if enc ();
  jj_stamp_if stamp ();
  jj_lane_ctl_if ctl ();

  logic [LANES*WORD_BITS-1:0] phy_tx_data;

  jj_lane_tx #(
      .LANES(LANES)
  ) u_lane_tx (
      .clk           (clk),
      .rst           (rst),
      .scan_en       (1'b0),
      .link_down     (link_down),
      .enc           (enc),
      .stamp         (stamp),
      .ctl           (ctl),
      .phy_tx_data   (phy_tx_data),
      .phy_tx_strobe (phy_tx_strobe),
      .phy_tx_lane_en(phy_tx_lane_en),
      .flit_sent     (),
      .replay_sent   (),
      .null_sent     ()
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The lane gate closes only after the edge that clears the output word, so
  // a lane with its clock stopped sends zero and a lane enabled again never
  // repeats an old word.

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always_comb begin
      if (started && !rst && !u_lane_tx.g_clock[lane].u_clock_gate.en) begin
        lane_gate_closed_on_zero : assert (phy_tx_data[lane*WORD_BITS+:WORD_BITS] == '0);
      end
    end
  end

endmodule
