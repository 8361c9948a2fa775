// ============================================================================
// jj_lane_deskew_chk.sv : Lane deskew assertions
// ============================================================================

module jj_lane_deskew_chk
  import jj_pkg::*;
#(
    parameter int unsigned LANES      = 16,
    parameter int unsigned DELAY_BITS = 6
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   in_valid,
    input logic [      LANES-1:0]                 aligned,
    input logic [      LANES-1:0]                 deskewed,
    input logic [      LANES-1:0][DELAY_BITS-1:0] delay,
    input logic [      LANES-1:0]                 waiting,
    input logic                                   hold,
    input logic                                   drain,
    input logic                                   emit,
    input logic [WCOUNT_BITS-1:0]                 ref_count,
    input logic                                   out_valid,
    input logic [      LANES-1:0]                 out_ready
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

  // ==========================================================================
  // Lane delays
  // ==========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    delay_in_range :
    assert property (deskewed[lane] |-> $signed(
        delay[lane]
    ) >= -$signed(
        DELAY_BITS'(SKEW_MAX)
    ) && $signed(
        delay[lane]
    ) <= $signed(
        DELAY_BITS'(SKEW_MAX)
    ));

    idle_lane_delay_zero :
    assert property (!deskewed[lane] |-> delay[lane] == '0);

    delay_moves_on_valid :
    assert property (!in_valid && !drain && aligned[lane] |=> $stable(delay[lane]));

    ready_lane_deskewed :
    assert property (out_ready[lane] |-> $past(aligned[lane] && deskewed[lane] && !waiting[lane]));

    // Delays in use lie within 0 to SKEW_MAX, and a drain takes a word off each
    delay_in_use_in_range :
    assert property (emit && deskewed[lane] |-> $signed(
        delay[lane]
    ) >= 0 && $signed(
        delay[lane]
    ) <= $signed(
        DELAY_BITS'(SKEW_MAX)
    ));

    drain_needs_stored_word :
    assert property (drain && deskewed[lane] |-> $signed(delay[lane]) > 0);
  end

  // ==========================================================================
  // Reference and hold
  // ==========================================================================

  hold_for_waiting_lane :
  assert property (hold |-> in_valid && |waiting);

  reference_waits :
  assert property (!in_valid && !drain |=> $stable(ref_count));

  drain_without_word :
  assert property (drain |-> !in_valid && !hold);

  reference_held :
  assert property (hold |=> $stable(ref_count));

  no_output_in_hold :
  assert property (out_valid |-> $past((in_valid && !hold) || drain));

endmodule

bind jj_lane_deskew jj_lane_deskew_chk #(
    .LANES     (LANES),
    .DELAY_BITS(DELAY_BITS)
) u_jj_lane_deskew_chk (
    .clk      (clk),
    .rst      (rst),
    .in_valid (in_valid),
    .aligned  (aligned),
    .deskewed (deskewed),
    .delay    (delay),
    .waiting  (waiting),
    .hold     (hold),
    .drain    (drain),
    .emit     (emit),
    .ref_count(ref_count),
    .out_valid(out_valid),
    .out_ready(out_ready)
);
