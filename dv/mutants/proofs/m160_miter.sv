// ============================================================================
// m160_miter.sv : Lane receive against mutant M160 from reset
// ============================================================================

module m160_miter
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic clk,
    input logic rst,
    input logic scan_en,

    input logic [LANES*WORD_BITS-1:0] phy_rx_data,
    input logic                       phy_rx_valid,
    input logic [          LANES-1:0] phy_rx_lane_up,

    input logic [WIDTH_CODE_BITS-1:0] rx_width,
    input logic [WIDTH_CODE_BITS-1:0] rx_width_next,
    input logic                       rx_switch_arm,

    input logic peer_valid,
    input hdr_t peer_hdr
);

  logic started = 1'b0;
  logic settled = 1'b0;

  // Compared below, so left out of pairs.svh
  localparam string UNPAIRED = {
    "live_older g_gate[*].u_lane_gate.enable_latched g_gate[*].u_rotate_gate.enable_latched ",
    "g_gate[*].u_line_gate.enable_latched"
  };

  always_ff @(posedge clk) begin
    started <= 1'b1;
    settled <= started;
  end

  // ==========================================================================
  // Both copies
  // ==========================================================================

  jj_rx_flit_if clean_rx ();
  jj_lane_ctl_if clean_ctl ();
  jj_peer_if clean_peer ();
  jj_rx_flit_if mutant_rx ();
  jj_lane_ctl_if mutant_ctl ();
  jj_peer_if mutant_peer ();

  // Shared inputs
  assign clean_ctl.rx_width       = width_e'(rx_width);
  assign clean_ctl.rx_width_next  = width_e'(rx_width_next);
  assign clean_ctl.rx_switch_arm  = rx_switch_arm;
  assign clean_peer.valid         = peer_valid;
  assign clean_peer.hdr           = peer_hdr;

  assign mutant_ctl.rx_width      = width_e'(rx_width);
  assign mutant_ctl.rx_width_next = width_e'(rx_width_next);
  assign mutant_ctl.rx_switch_arm = rx_switch_arm;
  assign mutant_peer.valid        = peer_valid;
  assign mutant_peer.hdr          = peer_hdr;

  jj_lane_rx #(
      .LANES(LANES)
  ) u_clean (
      .clk           (clk),
      .rst           (rst),
      .scan_en       (scan_en),
      .phy_rx_data   (phy_rx_data),
      .phy_rx_valid  (phy_rx_valid),
      .phy_rx_lane_up(phy_rx_lane_up),
      .rx            (clean_rx),
      .ctl           (clean_ctl),
      .peer          (clean_peer),
      .ts_lanes      (),
      .ts_framed     (),
      .lane_fault    (),
      .flit_drop     ()
  );

  jj_lane_rx_mutant #(
      .LANES(LANES)
  ) u_mutant (
      .clk           (clk),
      .rst           (rst),
      .scan_en       (scan_en),
      .phy_rx_data   (phy_rx_data),
      .phy_rx_valid  (phy_rx_valid),
      .phy_rx_lane_up(phy_rx_lane_up),
      .rx            (mutant_rx),
      .ctl           (mutant_ctl),
      .peer          (mutant_peer),
      .ts_lanes      (),
      .ts_framed     (),
      .lane_fault    (),
      .flit_drop     ()
  );

  // ==========================================================================
  // Common start
  // ==========================================================================
  // Each copy starts from its own arbitrary state, and every input is free
  // after a first reset cycle. From then on the registers without a reset are
  // assumed equal in both copies, and so is the descrambler, which takes its
  // reset only if its lane clock ran in the reset cycle.

  always_comb begin
    if (!started) begin
      assume (rst);
      assert (!settled);
    end
    if (started && !settled) begin
      assume (u_clean.flit == u_mutant.flit);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_start
    always_comb begin
      if (started && !settled) begin
        assume (u_clean.g_align[lane].u_align.current == u_mutant.g_align[lane].u_align.current);
        assume (u_clean.g_align[lane].u_align.previous == u_mutant.g_align[lane].u_align.previous);
        assume (u_clean.g_align[lane].u_align.out_word == u_mutant.g_align[lane].u_align.out_word);
        assume (u_clean.u_deskew.g_lane[lane].line == u_mutant.u_deskew.g_lane[lane].line);
        assume (u_clean.u_deskew.g_lane[lane].out_entry ==
                u_mutant.u_deskew.g_lane[lane].out_entry);
        assume (u_clean.g_descramble[lane].scrambler == u_mutant.g_descramble[lane].scrambler);
      end
    end
  end

  // ==========================================================================
  // Register pairs
  // ==========================================================================
  // Every output and register of the two copies is equal after the first
  // reset cycle, with the exceptions in UNPAIRED. The gate latches are equal
  // from the second clock edge on. live_older may differ in a lane while its
  // live_window bit is low. The mutant copy keeps its old live_older through
  // a reset, which clears live_window, and the first valid word after the
  // reset loads live_older from live_window in both copies.

  always_comb begin
    if (started) begin
      assert (((u_clean.live_older ^ u_mutant.live_older) & u_clean.live_window) == '0);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_gate_pair
    always_comb begin
      if (settled) begin
        assert (u_clean.g_gate[lane].u_lane_gate.enable_latched ==
                u_mutant.g_gate[lane].u_lane_gate.enable_latched);
        assert (u_clean.g_gate[lane].u_rotate_gate.enable_latched ==
                u_mutant.g_gate[lane].u_rotate_gate.enable_latched);
        assert (u_clean.g_gate[lane].u_line_gate.enable_latched ==
                u_mutant.g_gate[lane].u_line_gate.enable_latched);
      end
    end
  end

  `include "pairs.svh"

endmodule
