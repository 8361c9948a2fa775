// ============================================================================
// jj_reorder_buf_flat.sv : Flat-port synthesis wrapper of the reorder buffer
// ============================================================================

module jj_reorder_buf_flat
  import jj_pkg::*;
#(
    parameter  int unsigned DEPTH      = 256,
    localparam int unsigned HALF_ROWS  = DEPTH / 2,
    localparam int unsigned BANK_WORDS = (HALF_ROWS < BANK_ROWS) ? HALF_ROWS : BANK_ROWS,
    localparam int unsigned HALF_BANKS = HALF_ROWS / BANK_WORDS,
    localparam int unsigned BANKS      = 2 * HALF_BANKS
) (
    input logic clk,
    input logic rst,
    input logic link_down,
    input logic sleep_all,
    output logic [BANKS-1:0] bank_en,
    output logic [BANKS-1:0] bank_sleep,

    // Store interface
    input logic store_wr_valid,
    input seq_t store_wr_seq,
    input payload_t store_wr_payload,
    input logic store_next_valid,
    input seq_t store_next_seq,
    output seq_t store_rel_seq,
    output logic store_overflow,

    // Status interface
    output seq_t status_ack,

    // Stream interface
    output logic stream_valid,
    input logic stream_ready,
    output payload_t stream_payload
);

  jj_rob_if store ();
  assign store.wr_valid = store_wr_valid;
  assign store.wr_seq = store_wr_seq;
  assign store.wr_payload = store_wr_payload;
  assign store.next_valid = store_next_valid;
  assign store.next_seq = store_next_seq;
  assign store_rel_seq = store.rel_seq;
  assign store_overflow = store.overflow;

  jj_local_if status ();
  assign status_ack = status.ack;

  jj_payload_if stream ();
  assign stream_valid   = stream.valid;
  assign stream.ready   = stream_ready;
  assign stream_payload = stream.payload;

  jj_reorder_buf #(
      .DEPTH(DEPTH)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .link_down(link_down),
      .sleep_all(sleep_all),
      .store(store.rob),
      .status(status.rob),
      .stream(stream.src),
      .bank_en(bank_en),
      .bank_sleep(bank_sleep)
  );

endmodule
