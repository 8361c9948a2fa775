// ============================================================================
// jj_fec_dec_flat.sv : Flat-port synthesis wrapper of the FEC decoder
// ============================================================================

module jj_fec_dec_flat
  import jj_pkg::*;
  import jj_tables_pkg::*;
(
    input  logic       clk,
    input  logic       rst,
    output logic [1:0] stage_en,
    output logic [1:0] corrected_event,
    output logic       uncorrectable_event,

    // Rx interface
    input logic  rx_valid,
    input flit_t rx_flit,

    // Dec interface
    output logic dec_valid,
    output flit_t dec_flit,
    output logic dec_null_flit,
    output logic [1:0] dec_corrected,
    output logic dec_uncorrectable,
    output logic dec_crc_take
);

  jj_rx_flit_if rx ();
  assign rx.valid = rx_valid;
  assign rx.flit  = rx_flit;

  jj_dec_flit_if dec ();
  assign dec_valid = dec.valid;
  assign dec_flit = dec.flit;
  assign dec_null_flit = dec.null_flit;
  assign dec_corrected = dec.corrected;
  assign dec_uncorrectable = dec.uncorrectable;
  assign dec_crc_take = dec.crc_take;

  jj_fec_dec u_unit (
      .clk(clk),
      .rst(rst),
      .rx(rx.dst),
      .dec(dec.src),
      .stage_en(stage_en),
      .corrected_event(corrected_event),
      .uncorrectable_event(uncorrectable_event)
  );

endmodule
