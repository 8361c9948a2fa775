// ============================================================================
// tb_jj_tx_packer.sv : Flat-port harness for the packer tests
// ============================================================================

module tb_jj_tx_packer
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
    input  logic [CLASSES*CREDIT_BITS-1:0] avail,
    output logic [          CLASSES*9-1:0] consume,
    output logic                           payload_valid,
    input  logic                           payload_ready,
    output logic [       PAYLOAD_BITS-1:0] payload_data,
    output logic                           desc_error,
    output logic                           frame_error,
    output logic                           slots_held
);

  jj_credit_if #(.CLASSES(CLASSES)) credit ();
  jj_payload_if payload_bus ();

  assign credit.avail      = avail;
  assign consume           = credit.consume;
  assign payload_valid     = payload_bus.valid;
  assign payload_data      = payload_bus.payload;
  assign payload_bus.ready = payload_ready;

  jj_tx_packer #(
      .CLASSES(CLASSES)
  ) u_jj_tx_packer (
      .clk        (clk),
      .rst        (rst),
      .link_active(link_active),
      .link_down  (link_down),
      .tx_tdata   (tx_tdata),
      .tx_tkeep   (tx_tkeep),
      .tx_tsop    (tx_tsop),
      .tx_tvalid  (tx_tvalid),
      .tx_tready  (tx_tready),
      .tx_credits (tx_credits),
      .credit     (credit.gate),
      .payload    (payload_bus.src),
      .desc_error (desc_error),
      .frame_error(frame_error),
      .slots_held (slots_held)
  );

endmodule
