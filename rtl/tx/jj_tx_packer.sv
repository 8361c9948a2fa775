// ============================================================================
// jj_tx_packer.sv : TX slot packer and flit assembly
// ============================================================================

module jj_tx_packer
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input logic clk,
    input logic rst,

    // Link state from the power manager
    input logic link_active,
    input logic link_down,

    // TX stream
    input  logic [          BEAT_BITS-1:0] tx_tdata,
    input  logic [         BEAT_SLOTS-1:0] tx_tkeep,
    input  logic [         BEAT_SLOTS-1:0] tx_tsop,
    input  logic                           tx_tvalid,
    output logic                           tx_tready,
    output logic [CLASSES*CREDIT_BITS-1:0] tx_credits,

    // Credit gate and flit payload
    jj_credit_if.gate credit,
    jj_payload_if.src payload,

    // Slots taken from the stream and not yet handed to the flit builder
    output logic slots_held,

    // Fatal transaction-layer errors, held until link-down or reset
    output logic desc_error,
    output logic frame_error
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned FIFO_SLOTS = 64;
  localparam int unsigned PARSE_STARTS = BEAT_SLOTS / PKT_SLOTS_MIN;
  localparam int unsigned PTR_BITS = $clog2(FIFO_SLOTS);
  localparam int unsigned COUNT_BITS = $clog2(FIFO_SLOTS + 1);
  localparam int unsigned INDEX_BITS = $clog2(BEAT_SLOTS);
  localparam int unsigned WRITE_BITS = $clog2(BEAT_SLOTS + 1);

  logic flush;

  assign flush = rst || link_down;

  // ==========================================================================
  // Descriptor parse
  // ==========================================================================

  logic                                     room;
  logic                                     write;
  beat_t                                    write_beat;
  logic  [  INDEX_BITS-1:0]                 write_offset;
  logic  [  WRITE_BITS-1:0]                 write_count;
  logic                                     commit;
  logic  [  WRITE_BITS-1:0]                 commit_count;
  logic  [PARSE_STARTS-1:0]                 start_valid;
  logic  [PARSE_STARTS-1:0][INDEX_BITS-1:0] start_offset;
  logic  [PARSE_STARTS-1:0][           1:0] start_class;
  logic  [PARSE_STARTS-1:0][           6:0] start_credits;
  logic                                     boundary;
  logic                                     beat_waiting;
  logic                                     beat_held;

  jj_tx_packer_parse #(
      .CLASSES(CLASSES)
  ) u_parse (
      .clk          (clk),
      .rst          (flush),
      .link_active  (link_active),
      .tx_tdata     (tx_tdata),
      .tx_tkeep     (tx_tkeep),
      .tx_tsop      (tx_tsop),
      .tx_tvalid    (tx_tvalid),
      .tx_tready    (tx_tready),
      .room         (room),
      .write        (write),
      .write_beat   (write_beat),
      .write_offset (write_offset),
      .write_count  (write_count),
      .commit       (commit),
      .commit_count (commit_count),
      .start_valid  (start_valid),
      .start_offset (start_offset),
      .start_class  (start_class),
      .start_credits(start_credits),
      .boundary     (boundary),
      .beat_waiting (beat_waiting),
      .beat_held    (beat_held),
      .desc_error   (desc_error),
      .frame_error  (frame_error)
  );

  // ==========================================================================
  // Slot FIFO
  // ==========================================================================
  // Beat slot write_offset + i goes to bank (write_bank + i) mod BEAT_SLOTS,
  // and window slot k comes from bank (head + k) mod BEAT_SLOTS.

  logic  [INDEX_BITS-1:0] write_bank;
  logic  [  PTR_BITS-1:0] tail;
  logic  [  PTR_BITS-1:0] head;
  logic  [INDEX_BITS-1:0] write_shift;
  beat_t                  write_data;
  beat_t                  read_data;
  beat_t                  window;

  assign write_shift = write_offset - write_bank;

  jj_tx_slot_rotate u_write_rotate (
      .data_in (write_beat),
      .amount  (write_shift),
      .data_out(write_data)
  );

  jj_tx_slot_fifo #(
      .FIFO_SLOTS(FIFO_SLOTS)
  ) u_slot_fifo (
      .clk         (clk),
      .rst         (flush),
      .write       (write),
      .write_data  (write_data),
      .write_count (write_count),
      .write_bank  (write_bank),
      .commit      (commit),
      .commit_count(commit_count),
      .tail        (tail),
      .head        (head),
      .read_data   (read_data)
  );

  jj_tx_slot_rotate u_read_rotate (
      .data_in (read_data),
      .amount  (head[INDEX_BITS-1:0]),
      .data_out(window)
  );

  // ==========================================================================
  // Credit gate and flit assembly
  // ==========================================================================

  logic     [COUNT_BITS-1:0] count;
  logic                      out_valid;
  payload_t                  out_payload;

  jj_tx_packer_gate #(
      .CLASSES   (CLASSES),
      .FIFO_SLOTS(FIFO_SLOTS)
  ) u_gate (
      .clk          (clk),
      .rst          (flush),
      .commit       (commit),
      .commit_count (commit_count),
      .tail         (tail),
      .start_valid  (start_valid),
      .start_offset (start_offset),
      .start_class  (start_class),
      .start_credits(start_credits),
      .boundary     (boundary),
      .beat_waiting (beat_waiting),
      .room         (room),
      .head         (head),
      .count        (count),
      .window       (window),
      .avail        (credit.avail),
      .consume      (credit.consume),
      .out_valid    (out_valid),
      .out_ready    (payload.ready),
      .out_payload  (out_payload)
  );

  assign payload.valid   = out_valid;
  assign payload.payload = out_payload;
  assign slots_held      = beat_held || count != '0 || out_valid;

  for (genvar c = 0; c < CLASSES; c++) begin : g_credits
    assign tx_credits[c*CREDIT_BITS+:CREDIT_BITS] = credit.avail[c];
  end

endmodule
