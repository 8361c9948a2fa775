// ============================================================================
// jj_rx_unpack_flat.sv : Flat-port synthesis wrapper of the RX unpacker
// ============================================================================

module jj_rx_unpack_flat
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input  logic                       clk,
    input  logic                       rst,
    input  logic                       link_down,
    output logic [ BEAT_BITS-1:0]      rx_tdata,
    output logic [BEAT_SLOTS-1:0]      rx_tkeep,
    output logic [BEAT_SLOTS-1:0]      rx_tsop,
    output logic [          31:0]      rx_tclass,
    output logic                       rx_tabort,
    output logic                       rx_tvalid,
    input  logic                       rx_tready,
    output logic [   CLASSES-1:0][8:0] rx_delivered,
    output logic                       desc_error,

    // Flit interface
    input logic flit_valid,
    output logic flit_ready,
    input payload_t flit_payload
);

  jj_payload_if flit ();
  assign flit.valid   = flit_valid;
  assign flit_ready   = flit.ready;
  assign flit.payload = flit_payload;

  jj_rx_unpack #(
      .CLASSES(CLASSES)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .link_down(link_down),
      .flit(flit.dst),
      .rx_tdata(rx_tdata),
      .rx_tkeep(rx_tkeep),
      .rx_tsop(rx_tsop),
      .rx_tclass(rx_tclass),
      .rx_tabort(rx_tabort),
      .rx_tvalid(rx_tvalid),
      .rx_tready(rx_tready),
      .rx_delivered(rx_delivered),
      .desc_error(desc_error)
  );

endmodule
