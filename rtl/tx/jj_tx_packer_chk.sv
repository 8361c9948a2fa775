// ============================================================================
// jj_tx_packer_chk.sv : Stream, FIFO and credit gate assertions
// ============================================================================

module jj_tx_packer_chk
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input logic                                       clk,
    input logic                                       rst,
    input logic                                       link_active,
    input logic                                       link_down,
    input logic     [BEAT_SLOTS-1:0]                  tx_tkeep,
    input logic     [BEAT_SLOTS-1:0]                  tx_tsop,
    input logic     [ BEAT_BITS-1:0]                  tx_tdata,
    input logic                                       tx_tvalid,
    input logic                                       tx_tready,
    input logic     [   CLASSES-1:0][CREDIT_BITS-1:0] avail,
    input logic     [   CLASSES-1:0][            8:0] consume,
    input logic                                       out_valid,
    input logic                                       out_ready,
    input payload_t                                   out_payload,
    input logic                                       fatal,
    input logic     [           6:0]                  count,
    input logic     [FLIT_SLOTS-1:0]                  window_start,
    input logic     [           4:0]                  window_fill,
    input logic                                       emit,
    input logic     [           4:0]                  eligible,
    input logic                                       ends_packet
);

  default clocking @(posedge clk);
  endclocking

  // Transaction-layer stream rules
  keep_contiguous :
  assume property (disable iff (rst) tx_tvalid |-> ((tx_tkeep & (tx_tkeep + 1'b1)) == '0));

  stream_held :
  assume property (disable iff (rst) tx_tvalid && !tx_tready |=> tx_tvalid && $stable(
      tx_tdata
  ) && $stable(
      tx_tkeep
  ) && $stable(
      tx_tsop
  ));

  // Stream ready
  ready_low_in_reset :
  assert property (rst |-> !tx_tready);

  ready_low_link_down :
  assert property ((link_down || !link_active) |-> !tx_tready);

  ready_low_fatal :
  assert property (disable iff (rst) fatal |-> !tx_tready);

  // Payload handshake
  payload_held :
  assert property (disable iff (rst || link_down) out_valid && !out_ready |=> out_valid && $stable(
      out_payload
  ));

  payload_known :
  assert property (disable iff (rst) out_valid |-> !$isunknown(out_payload[DESC_BITS-1:0]));

  // Slot FIFO
  fifo_bound :
  assert property (disable iff (rst) count <= 7'd64);

  window_starts_bound :
  assert property (disable iff (rst) $countones(window_start) <= 4);

  window_within_fifo :
  assert property (disable iff (rst) 7'(window_fill) <= count && window_fill <= 5'd15);

  pop_within_fill :
  assert property (disable iff (rst) emit |-> 7'(eligible) <= count && eligible != '0);

  // A flit closes early only after a complete packet
  early_close_complete :
  assert property (disable iff (rst) emit && eligible != 5'd15 |-> ends_packet);

  // Credits never go negative
  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    consume_covered :
    assert property (disable iff (rst) 10'(consume[c]) <= avail[c]);
  end

endmodule

bind jj_tx_packer jj_tx_packer_chk #(
    .CLASSES(CLASSES)
) u_jj_tx_packer_chk (
    .clk         (clk),
    .rst         (rst),
    .link_active (link_active),
    .link_down   (link_down),
    .tx_tkeep    (tx_tkeep),
    .tx_tsop     (tx_tsop),
    .tx_tdata    (tx_tdata),
    .tx_tvalid   (tx_tvalid),
    .tx_tready   (tx_tready),
    .avail       (credit.avail),
    .consume     (credit.consume),
    .out_valid   (out_valid),
    .out_ready   (payload.ready),
    .out_payload (out_payload),
    .fatal       (fatal),
    .count       (count),
    .window_start(window_start),
    .window_fill (window_fill),
    .emit        (emit),
    .eligible    (eligible),
    .ends_packet (ends_packet)
);
