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
    input logic                                       beat_held,
    input logic                                       slots_held,
    input logic                                       write,
    input logic     [           4:0]                  write_count,
    input logic                                       commit,
    input logic     [           4:0]                  commit_count,
    input logic                                       room,
    input logic     [           6:0]                  count,
    input logic     [           4:0]                  queue_count,
    input logic                                       boundary,
    input logic                                       emit,
    input logic     [           3:0]                  pop_count,
    input logic                                       blocked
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

  // Transaction-layer stream rules
  keep_contiguous :
  assume property (disable iff (!reset_seen || rst) tx_tvalid |-> ((tx_tkeep & (tx_tkeep + 1'b1)) == '0));

  stream_held :
  assume property (disable iff (!reset_seen || rst) tx_tvalid && !tx_tready |=> tx_tvalid && $stable(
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
  assert property (disable iff (!reset_seen && !rst) (link_down || !link_active) |-> !tx_tready);

  ready_low_fatal :
  assert property (disable iff (!reset_seen || rst) fatal |-> !tx_tready);

  // Payload handshake
  payload_held :
  assert property (disable iff (!reset_seen || rst || link_down) out_valid && !out_ready |=> out_valid && $stable(
      out_payload
  ));

  payload_known :
  assert property (disable iff (!reset_seen || rst) out_valid |-> !$isunknown(
      out_payload[DESC_BITS-1:0]
  ));

  emit_with_room :
  assert property (disable iff (!reset_seen || rst || link_down) emit |-> !out_valid || out_ready);

  // Slot FIFO
  fifo_bound :
  assert property (disable iff (!reset_seen || rst) count <= 7'd64);

  write_within_room :
  assert property (disable iff (!reset_seen || rst) write |-> room && write_count <= 5'd16);

  commit_after_write :
  assert property (disable iff (!reset_seen || rst || link_down) commit |-> $past(
      write
  ) && commit_count == $past(
      write_count
  ));

  count_update :
  assert property (disable iff (!reset_seen || rst || link_down) 1'b1 |=> count == $past(
      count + (commit ? 7'(commit_count) : 7'd0) - 7'(pop_count)
  ));

  pop_within_fifo :
  assert property (disable iff (!reset_seen || rst) 7'(pop_count) <= count);

  pop_only_at_emit :
  assert property (disable iff (!reset_seen || rst) (pop_count != '0) == emit);

  // Start queue, at most one start in every four FIFO slots
  queue_bound :
  assert property (disable iff (!reset_seen || rst) 7'(queue_count) * 7'd4 <= count + 7'd3);

  // A flit closes early only after a complete packet
  early_close_complete :
  assert property (disable iff (!reset_seen || rst) emit && pop_count != 4'd15 |-> blocked || (7'(
      pop_count
  ) == count && boundary));

  // Held slots
  held_covers_fifo :
  assert property (disable iff (!reset_seen || rst) (count != '0 || out_valid || beat_held) |-> slots_held);

  held_only_with_slots :
  assert property (disable iff (!reset_seen || rst) slots_held |-> count != '0 || out_valid || beat_held);

  // Credits never go negative
  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    consume_covered :
    assert property (disable iff (!reset_seen || rst) 10'(consume[c]) <= avail[c]);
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
    .fatal       (desc_error || frame_error),
    .beat_held   (beat_held),
    .slots_held  (slots_held),
    .write       (write),
    .write_count (write_count),
    .commit      (commit),
    .commit_count(commit_count),
    .room        (room),
    .count       (count),
    .queue_count (u_gate.queue_count),
    .boundary    (boundary),
    .emit        (u_gate.emit),
    .pop_count   (u_gate.pop_count),
    .blocked     (u_gate.blocked)
);
