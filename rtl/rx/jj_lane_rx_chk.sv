// ============================================================================
// jj_lane_rx_chk.sv : Lane receive framing assertions
// ============================================================================

module jj_lane_rx_chk
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   desk_valid,
    input logic                   desk_ts_first,
    input logic                   framed,
    input logic   [          2:0] index,
    input width_e                 width_q,
    input width_e                 rx_width,
    input logic                   flit_valid,
    input logic                   flit_drop,
    input logic   [MAX_LANES-1:0] rx_aligned
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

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

  // ==========================================================================
  // Status
  // ==========================================================================

  no_lane_above_lanes :
  assert property (32'(rx_aligned >> LANES) == 0);

endmodule

bind jj_lane_rx jj_lane_rx_chk #(
    .LANES(LANES)
) u_jj_lane_rx_chk (
    .clk          (clk),
    .rst          (rst),
    .desk_valid   (desk_valid),
    .desk_ts_first(desk_ts[0]),
    .framed       (framed),
    .index        (index),
    .width_q      (width_q),
    .rx_width     (ctl.rx_width),
    .flit_valid   (flit_valid),
    .flit_drop    (flit_drop),
    .rx_aligned   (ctl.rx_aligned)
);
