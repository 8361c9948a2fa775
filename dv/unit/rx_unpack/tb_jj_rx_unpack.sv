// ============================================================================
// tb_jj_rx_unpack.sv : Flat-port harness for the unpacker tests
// ============================================================================

module tb_jj_rx_unpack
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input  logic                    clk,
    input  logic                    rst,
    input  logic                    link_down,
    input  logic                    flit_valid,
    output logic                    flit_ready,
    input  logic [PAYLOAD_BITS-1:0] flit_payload,
    output logic [   BEAT_BITS-1:0] rx_tdata,
    output logic [  BEAT_SLOTS-1:0] rx_tkeep,
    output logic [  BEAT_SLOTS-1:0] rx_tsop,
    output logic [            31:0] rx_tclass,
    output logic                    rx_tabort,
    output logic                    rx_tvalid,
    input  logic                    rx_tready,
    output logic [   CLASSES*9-1:0] rx_delivered,
    output logic                    desc_error
);

  jj_payload_if flit ();

  assign flit.valid   = flit_valid;
  assign flit.payload = flit_payload;
  assign flit_ready   = flit.ready;

  jj_rx_unpack #(
      .CLASSES(CLASSES)
  ) u_jj_rx_unpack (
      .clk         (clk),
      .rst         (rst),
      .link_down   (link_down),
      .flit        (flit.dst),
      .rx_tdata    (rx_tdata),
      .rx_tkeep    (rx_tkeep),
      .rx_tsop     (rx_tsop),
      .rx_tclass   (rx_tclass),
      .rx_tabort   (rx_tabort),
      .rx_tvalid   (rx_tvalid),
      .rx_tready   (rx_tready),
      .rx_delivered(rx_delivered),
      .desc_error  (desc_error)
  );

endmodule
