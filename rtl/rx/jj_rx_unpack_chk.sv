// ============================================================================
// jj_rx_unpack_chk.sv : RX stream and flit handshake assertions
// ============================================================================

module jj_rx_unpack_chk
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  link_down,
    input logic                  flit_valid,
    input logic                  flit_ready,
    input logic [ BEAT_BITS-1:0] rx_tdata,
    input logic [BEAT_SLOTS-1:0] rx_tkeep,
    input logic [BEAT_SLOTS-1:0] rx_tsop,
    input logic [          31:0] rx_tclass,
    input logic                  rx_tabort,
    input logic                  rx_tvalid,
    input logic                  rx_tready,
    input logic [ CLASSES*9-1:0] rx_delivered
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

  // Flit handshake
  flit_ready_low_in_reset :
  assert property (disable iff (!reset_seen && !rst) (rst || link_down) |-> !flit_ready);

  flit_held :
  assume property (disable iff (!reset_seen || rst || link_down) flit_valid && !flit_ready |=> flit_valid);

  // RX stream handshake
  stream_held :
  assert property (disable iff (!reset_seen || rst) rx_tvalid && !rx_tready |=> rx_tvalid && $stable(
      rx_tdata
  ) && $stable(
      rx_tkeep
  ) && $stable(
      rx_tsop
  ) && $stable(
      rx_tclass
  ) && $stable(
      rx_tabort
  ));

  valid_known :
  assert property (disable iff (!reset_seen || rst) !$isunknown(rx_tvalid));

  beat_known :
  assert property (disable iff (!reset_seen || rst) rx_tvalid |-> !$isunknown(
      {rx_tkeep, rx_tsop, rx_tclass, rx_tabort}
  ));

  // Beat shape
  abort_empty :
  assert property (disable iff (!reset_seen || rst) rx_tvalid && rx_tabort |-> rx_tkeep == '0 && rx_tsop == '0);

  keep_contiguous :
  assert property (disable iff (!reset_seen || rst) rx_tvalid && !rx_tabort |->
      rx_tkeep != '0 && !rx_tkeep[BEAT_SLOTS-1] && ((rx_tkeep & (rx_tkeep + 1'b1)) == '0));

  sop_in_keep :
  assert property (disable iff (!reset_seen || rst) rx_tvalid |-> (rx_tsop & ~rx_tkeep) == '0);

  // Credits are reported in the handshake cycle of a beat that starts packets
  delivered_on_handshake :
  assert property (disable iff (!reset_seen || rst) rx_delivered != '0 |->
      rx_tvalid && rx_tready && !rx_tabort && rx_tsop != '0);

  delivered_with_start :
  assert property (disable iff (!reset_seen || rst) rx_tvalid && rx_tready && rx_tsop != '0 |-> rx_delivered != '0);

  for (genvar s = 0; s < BEAT_SLOTS; s++) begin : g_slot
    class_in_range :
    assert property (disable iff (!reset_seen || rst) rx_tvalid && rx_tsop[s] |->
        32'(rx_tclass[2*s+:2]) < CLASSES);
  end

endmodule

bind jj_rx_unpack jj_rx_unpack_chk #(
    .CLASSES(CLASSES)
) u_jj_rx_unpack_chk (
    .clk         (clk),
    .rst         (rst),
    .link_down   (link_down),
    .flit_valid  (flit.valid),
    .flit_ready  (flit.ready),
    .rx_tdata    (rx_tdata),
    .rx_tkeep    (rx_tkeep),
    .rx_tsop     (rx_tsop),
    .rx_tclass   (rx_tclass),
    .rx_tabort   (rx_tabort),
    .rx_tvalid   (rx_tvalid),
    .rx_tready   (rx_tready),
    .rx_delivered(rx_delivered)
);
