// ============================================================================
// jj_tx_packer_flat.sv : Flat-port synthesis wrapper of the TX slot packer
// ============================================================================

module jj_tx_packer_flat
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input  logic                           clk,
    input  logic                           rst,
    input  logic                           link_active,
    input  logic                           link_down,
    input  logic [          BEAT_BITS-1:0] tx_tdata,
    input  logic [         BEAT_SLOTS-1:0] tx_tkeep,
    input  logic [         BEAT_SLOTS-1:0] tx_tsop,
    input  logic                           tx_tvalid,
    output logic                           tx_tready,
    output logic [CLASSES*CREDIT_BITS-1:0] tx_credits,
    output logic                           slots_held,
    output logic                           desc_error,
    output logic                           frame_error,

    // Credit interface
    input logic [CLASSES-1:0][CREDIT_BITS-1:0] credit_avail,
    output logic [CLASSES-1:0][8:0] credit_consume,

    // Payload interface
    output logic payload_valid,
    input logic payload_ready,
    output payload_t payload_data
);

  jj_credit_if #(.CLASSES(CLASSES)) credit ();
  assign credit.avail   = credit_avail;
  assign credit_consume = credit.consume;

  jj_payload_if payload ();
  assign payload_valid = payload.valid;
  assign payload.ready = payload_ready;
  assign payload_data  = payload.payload;

  jj_tx_packer #(
      .CLASSES(CLASSES)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .link_active(link_active),
      .link_down(link_down),
      .tx_tdata(tx_tdata),
      .tx_tkeep(tx_tkeep),
      .tx_tsop(tx_tsop),
      .tx_tvalid(tx_tvalid),
      .tx_tready(tx_tready),
      .tx_credits(tx_credits),
      .credit(credit.gate),
      .payload(payload.src),
      .slots_held(slots_held),
      .desc_error(desc_error),
      .frame_error(frame_error)
  );

endmodule
