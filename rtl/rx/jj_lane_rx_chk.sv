// ============================================================================
// jj_lane_rx_chk.sv : Lane receive framing and switch assertions
// ============================================================================

module jj_lane_rx_chk
  import jj_pkg::*;
#(
    parameter int unsigned LANES        = 16,
    parameter int unsigned PEER_LATENCY = 6
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   desk_valid,
    input logic   [    LANES-1:0] desk_ready,
    input logic                   desk_ts_first,
    input logic                   framed,
    input logic   [          2:0] index,
    input width_e                 width_q,
    input width_e                 rx_width,
    input width_e                 rx_width_next,
    input logic                   flit_valid,
    input logic                   flit_drop,
    input logic   [MAX_LANES-1:0] rx_aligned,
    input logic                   peer_valid,
    input logic                   switch_arm,
    input logic                   switch_placed,
    input logic                   switch_pulse,
    input logic                   switch_seq_valid,
    input logic   [    LANES-1:0] lane_held,
    input logic                   window_valid,
    input logic                   rotated_valid,
    input logic   [    LANES-1:0] live_window,
    input logic   [    LANES-1:0] live_rotated,
    input logic   [    LANES-1:0] lane_clk_en,
    input logic   [    LANES-1:0] rotate_clk_en,
    input logic   [    LANES-1:0] line_clk_en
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

  localparam int unsigned AGE_BITS = $clog2(SKEW_MAX + 1);

  function automatic int unsigned width_lanes(input width_e code);
    return 1 << code;
  endfunction

  // ==========================================================================
  // Width and framing
  // ==========================================================================

  width_supported :
  assert property (desk_valid && desk_ts_first |->
      rx_width >= WIDTH_X2 && rx_width <= WIDTH_X16 && width_lanes(
      rx_width
  ) <= LANES);

  index_in_flit :
  assert property (32'(index) < (FLIT_BITS / WORD_BITS >> width_q));

  flit_after_word :
  assert property (flit_valid || flit_drop |-> $past(desk_valid && framed));

  flit_or_drop :
  assert property (!(flit_valid && flit_drop));

  // At x16 a flit can follow every word, at narrower widths never two in a row
  flit_spacing :
  assert property (flit_valid && width_q != WIDTH_X16 |=> !flit_valid);

  width_at_training_or_switch :
  assert property (!$past(
      rst
  ) && $changed(
      width_q
  ) |-> $past(
      desk_valid && desk_ts_first
  ) || switch_pulse);

  // ==========================================================================
  // Ready lanes
  // ==========================================================================
  // Tracked here from the deskew outputs alone, apart from the framing logic

  logic [LANES-1:0] data_lanes;
  logic             word_taken;
  logic             word_last;
  logic             word_unready;
  logic             flit_unready;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      data_lanes[lane] = width_lanes(width_q) > lane;
    end
  end

  assign word_taken   = desk_valid && framed && desk_ready[0] && !desk_ts_first;
  assign word_last    = 32'(index) == (FLIT_BITS / WORD_BITS >> width_q) - 1;
  assign word_unready = |(data_lanes & ~desk_ready);

  always_ff @(posedge clk) begin
    if (rst) begin
      flit_unready <= 1'b0;
    end else if (desk_valid && (!desk_ready[0] || desk_ts_first)) begin
      flit_unready <= 1'b0;
    end else if (word_taken) begin
      flit_unready <= (flit_unready || word_unready) && !word_last;
    end
  end

  flit_from_ready_lanes :
  assert property (flit_valid |-> $past(word_taken && !flit_unready && !word_unready));

  // ==========================================================================
  // Width switch
  // ==========================================================================

  logic switch_seen;
  logic seq_owed;

  always_ff @(posedge clk) begin
    if (rst) begin
      switch_seen <= 1'b0;
      seq_owed    <= 1'b0;
    end else begin
      switch_seen <= switch_arm && (switch_seen || switch_pulse);
      seq_owed    <= switch_pulse || (seq_owed && !switch_seq_valid);
    end
  end

  header_latency :
  assert property (peer_valid |-> $past(flit_valid, PEER_LATENCY));

  switch_when_armed :
  assert property (switch_pulse |-> $past(switch_arm));

  switch_once_per_arm :
  assert property (switch_pulse |-> !switch_seen);

  switch_to_granted_width :
  assert property (switch_pulse |-> width_q == $past(rx_width_next));

  seq_after_switch :
  assert property (switch_seq_valid |-> seq_owed);

  placed_when_armed :
  assert property (switch_placed |-> $past(switch_arm));

  switch_placed_first :
  assert property (switch_pulse |-> switch_placed);

  // Only leaving lanes of a placed narrowing are held up
  held_when_placed :
  assert property (lane_held != '0 |-> switch_placed);

  logic [LANES-1:0] next_lanes;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      next_lanes[lane] = lane < width_lanes(rx_width_next);
    end
  end

  held_lanes_leave :
  assert property ((lane_held & next_lanes) == '0);

  // ==========================================================================
  // Status
  // ==========================================================================

  no_lane_above_lanes :
  assert property (32'(rx_aligned >> LANES) == 0);

  // ==========================================================================
  // Lane clock gates
  // ==========================================================================
  // The age of the newest live word in the delay line counts the line shifts
  // since it entered, so the line holds a live word while the age is below
  // SKEW_MAX. The line has no reset, so words from before reset are not live.

  for (genvar lane = 0; lane < LANES; lane++) begin : g_gate
    logic [AGE_BITS-1:0] live_age;
    logic                line_live;

    always_ff @(posedge clk) begin
      if (rst) begin
        live_age <= AGE_BITS'(SKEW_MAX);
      end else if (line_clk_en[lane]) begin
        if (rotated_valid && live_rotated[lane]) begin
          live_age <= '0;
        end else if (live_age != AGE_BITS'(SKEW_MAX)) begin
          live_age <= live_age + 1'b1;
        end
      end
    end

    assign line_live = live_age != AGE_BITS'(SKEW_MAX);

    lane_gate_holds_live :
    assert property (live_window[lane] || live_rotated[lane] || line_live |-> lane_clk_en[lane]);

    rotate_gate_takes_live :
    assert property (window_valid && live_window[lane] |-> rotate_clk_en[lane]);

    line_gate_shifts_live :
    assert property (rotated_valid && (live_rotated[lane] || line_live) |-> line_clk_en[lane]);
  end

endmodule

bind jj_lane_rx jj_lane_rx_chk #(
    .LANES       (LANES),
    .PEER_LATENCY(PEER_LATENCY)
) u_jj_lane_rx_chk (
    .clk             (clk),
    .rst             (rst),
    .desk_valid      (desk_valid),
    .desk_ready      (desk_ready),
    .desk_ts_first   (desk_ts[0]),
    .framed          (framed),
    .index           (index),
    .width_q         (width_q),
    .rx_width        (ctl.rx_width),
    .rx_width_next   (ctl.rx_width_next),
    .flit_valid      (flit_valid),
    .flit_drop       (flit_drop),
    .rx_aligned      (ctl.rx_aligned),
    .peer_valid      (peer.valid),
    .switch_arm      (ctl.rx_switch_arm),
    .switch_placed   (ctl.rx_switch_placed),
    .switch_pulse    (ctl.rx_switch),
    .switch_seq_valid(ctl.rx_switch_seq_valid),
    .lane_held       (lane_held),
    .window_valid    (window_valid),
    .rotated_valid   (rotated_valid),
    .live_window     (live_window),
    .live_rotated    (live_rotated),
    .lane_clk_en     (lane_clk_en),
    .rotate_clk_en   (rotate_clk_en),
    .line_clk_en     (line_clk_en)
);
