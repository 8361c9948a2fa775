// ============================================================================
// jj_reorder_buf_tb.sv : Reorder buffer alone with flat ports
// ============================================================================

module jj_reorder_buf_tb
  import jj_pkg::*;
#(
    parameter  int unsigned DEPTH      = 256,
    localparam int unsigned HALF_ROWS  = DEPTH / 2,
    localparam int unsigned BANK_WORDS = (HALF_ROWS < BANK_ROWS) ? HALF_ROWS : BANK_ROWS,
    localparam int unsigned BANKS      = 2 * (HALF_ROWS / BANK_WORDS)
) (
    input logic clk,
    input logic rst,
    input logic link_down,
    input logic sleep_all,

    // Writes and their announcement
    input  logic     wr_valid,
    input  seq_t     wr_seq,
    input  payload_t wr_payload,
    input  logic     next_valid,
    input  seq_t     next_seq,
    output seq_t     rel_seq,
    output logic     overflow,
    output seq_t     ack,

    // Released payloads
    output logic     out_valid,
    input  logic     out_ready,
    output payload_t out_payload,

    output logic [BANKS-1:0] bank_en
);

  jj_rob_if rob ();
  jj_local_if local_if ();
  jj_payload_if release_if ();

  assign rob.wr_valid         = wr_valid;
  assign rob.wr_seq           = wr_seq;
  assign rob.wr_payload       = wr_payload;
  assign rob.next_valid       = next_valid;
  assign rob.next_seq         = next_seq;
  assign rel_seq              = rob.rel_seq;
  assign overflow             = rob.overflow;
  assign ack                  = local_if.ack;
  assign out_valid            = release_if.valid;
  assign out_payload          = release_if.payload;
  assign release_if.ready     = out_ready;

  // Request fields belong to the checker
  assign local_if.req_valid   = 1'b0;
  assign local_if.req_go_back = 1'b0;
  assign local_if.req_seq     = '0;

  jj_reorder_buf #(
      .DEPTH(DEPTH)
  ) u_reorder_buf (
      .clk      (clk),
      .rst      (rst),
      .scan_en  (1'b0),
      .link_down(link_down),
      .sleep_all(sleep_all),
      .store    (rob),
      .status   (local_if),
      .stream   (release_if),
      .bank_en  (bank_en)
  );

endmodule
