// ============================================================================
// lane_gate_prove.sv : Lane receive clock gate enables
// ============================================================================

module lane_gate_prove
  import jj_pkg::*;
#(
    parameter int unsigned GATE  = 0,
    parameter int unsigned LANES = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic [LANES*WORD_BITS-1:0] phy_rx_data,
    input logic                       phy_rx_valid,
    input logic [          LANES-1:0] phy_rx_lane_up
);

  localparam int unsigned ENTRY_BITS = WORD_BITS + 3;

  localparam int unsigned GATE_LANE = 0;
  localparam int unsigned GATE_ROTATE = 1;
  localparam int unsigned GATE_LINE = 2;
  localparam int unsigned GATE_FIRST_WORD = 3;

  // ==========================================================================
  // Lane receive
  // ==========================================================================
  // The control inputs from the power manager are left undriven, so they are
  // free in every cycle.

  jj_rx_flit_if rx ();
  jj_lane_ctl_if ctl ();
  jj_peer_if peer ();

  jj_lane_rx #(
      .LANES(LANES)
  ) u_lane_rx (
      .clk           (clk),
      .rst           (rst),
      .scan_en       (1'b0),
      .phy_rx_data   (phy_rx_data),
      .phy_rx_valid  (phy_rx_valid),
      .phy_rx_lane_up(phy_rx_lane_up),
      .rx            (rx),
      .ctl           (ctl),
      .peer          (peer),
      .ts_lanes      (),
      .ts_framed     (),
      .lane_fault    (),
      .flit_drop     ()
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
  // A live word must reach the deskew output register, which runs from the
  // lane clock, so the lane gate is open while the window, the rotation
  // register or the delay line holds one. The rotation and line registers
  // have no load enable, so their gates must open for every valid word that
  // they take while it is live or while the line still holds a live word.

  // The delay line has no reset, so only the slots written since reset are
  // looked at. The line proofs keep the latch model of the gate and run with
  // a free clock, so that a closed gate holds the line still.
  localparam int unsigned FILL_BITS = $clog2(SKEW_MAX + 1);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [FILL_BITS-1:0] filled;
    logic                 line_live;

    always_ff @(posedge clk) begin
      if (rst) begin
        filled <= '0;
      end else if (u_lane_rx.g_gate[lane].u_line_gate.en && filled != FILL_BITS'(SKEW_MAX)) begin
        filled <= filled + 1'b1;
      end
    end

    always_comb begin
      line_live = 1'b0;
      for (int slot = 0; slot < SKEW_MAX; slot++) begin
        if (FILL_BITS'(slot) < filled) begin
          line_live |= u_lane_rx.u_deskew.g_lane[lane].line[slot][ENTRY_BITS-1];
        end
      end
    end

    always_comb begin
      if (started && !rst) begin
        if (GATE == GATE_LANE) begin
          lane_gate_holds_live :
          assert (!(u_lane_rx.live_window[lane] || u_lane_rx.live_rotated[lane] || line_live) ||
                  u_lane_rx.g_gate[lane].u_lane_gate.en);
        end
        if (GATE == GATE_ROTATE) begin
          rotate_gate_takes_live :
          assert (!(u_lane_rx.window_valid && u_lane_rx.live_window[lane]) ||
                  u_lane_rx.g_gate[lane].u_rotate_gate.en);
        end
        // Fails: the gate opens one cycle after the internal lane-up rises,
        // so the first valid word of a rising lane misses the window while
        // its live mark is set
        if (GATE == GATE_FIRST_WORD) begin
          lane_gate_takes_live :
          assert (!(phy_rx_valid && u_lane_rx.live[lane]) || u_lane_rx.g_gate[lane].u_lane_gate.en);
        end
        if (GATE == GATE_LINE) begin
          line_gate_shifts_live :
          assert (!(u_lane_rx.rotated_valid && (u_lane_rx.live_rotated[lane] || line_live)) ||
                  u_lane_rx.g_gate[lane].u_line_gate.en);
        end
      end
    end
  end

endmodule
