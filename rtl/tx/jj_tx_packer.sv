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
  localparam int unsigned POP_BITS = $clog2(FLIT_SLOTS + 1);
  localparam int unsigned QCOUNT_BITS = $clog2(FIFO_SLOTS / PKT_SLOTS_MIN + 1);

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
  // Beat slot write_offset + i goes to bank (tail + i) mod BEAT_SLOTS, and
  // window slot k comes from bank (head + k) mod BEAT_SLOTS.

  logic  [  PTR_BITS-1:0] tail;
  logic  [  PTR_BITS-1:0] head;
  logic  [COUNT_BITS-1:0] count;
  logic  [  POP_BITS-1:0] pop_count;
  logic  [INDEX_BITS-1:0] write_shift;
  beat_t                  write_data;
  beat_t                  read_data;
  beat_t                  window;

  assign write_shift = write_offset - tail[INDEX_BITS-1:0];

  jj_tx_slot_rotate u_write_rotate (
      .data_in (write_beat),
      .amount  (write_shift),
      .data_out(write_data)
  );

  jj_tx_slot_fifo #(
      .FIFO_SLOTS(FIFO_SLOTS)
  ) u_slot_fifo (
      .clk        (clk),
      .rst        (flush),
      .write      (write),
      .write_data (write_data),
      .write_count(write_count),
      .room       (room),
      .tail       (tail),
      .pop_count  (pop_count),
      .read_data  (read_data),
      .head       (head),
      .count      (count)
  );

  jj_tx_slot_rotate u_read_rotate (
      .data_in (read_data),
      .amount  (head[INDEX_BITS-1:0]),
      .data_out(window)
  );

  // ==========================================================================
  // Credit gate and close rule
  // ==========================================================================

  logic                   out_valid;
  logic                   out_load;
  logic                   emit;
  logic [ FLIT_SLOTS-1:0] keep;
  logic                   blocked;
  logic [QCOUNT_BITS-1:0] queue_count;

  assign out_load = !out_valid || payload.ready;

  jj_tx_packer_gate #(
      .CLASSES   (CLASSES),
      .FIFO_SLOTS(FIFO_SLOTS)
  ) u_gate (
      .clk          (clk),
      .rst          (flush),
      .write        (write),
      .tail         (tail),
      .start_valid  (start_valid),
      .start_offset (start_offset),
      .start_class  (start_class),
      .start_credits(start_credits),
      .head         (head),
      .count        (count),
      .boundary     (boundary),
      .beat_waiting (beat_waiting),
      .avail        (credit.avail),
      .consume      (credit.consume),
      .out_load     (out_load),
      .emit         (emit),
      .pop_count    (pop_count),
      .keep         (keep),
      .blocked      (blocked),
      .queue_count  (queue_count)
  );

  for (genvar c = 0; c < CLASSES; c++) begin : g_credits
    assign tx_credits[c*CREDIT_BITS+:CREDIT_BITS] = credit.avail[c];
  end

  // ==========================================================================
  // Payload output register
  // ==========================================================================

  payload_t out_payload;

  assign payload.valid   = out_valid;
  assign payload.payload = out_payload;
  assign slots_held      = beat_held || count != '0 || out_valid;

  always_ff @(posedge clk) begin
    if (flush) begin
      out_valid <= 1'b0;
    end else if (emit) begin
      out_valid <= 1'b1;
    end else if (payload.ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      for (int k = 0; k < FLIT_SLOTS; k++) begin
        out_payload[k*SLOT_BITS+:SLOT_BITS] <= keep[k] ? window[k*SLOT_BITS+:SLOT_BITS] : '0;
      end
    end
  end

endmodule
