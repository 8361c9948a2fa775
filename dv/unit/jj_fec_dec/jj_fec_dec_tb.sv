// ============================================================================
// jj_fec_dec_tb.sv : Flat-port testbench top for jj_fec_dec
// ============================================================================

module jj_fec_dec_tb
  import jj_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic  in_valid,
    input flit_t in_flit,

    output logic        out_valid,
    output flit_t       out_flit,
    output logic        out_null,
    output logic  [1:0] out_corrected,
    output logic        out_uncorrectable,
    output logic        out_crc_take,

    output logic [1:0] stage_en,
    output logic [1:0] corrected_event,
    output logic       uncorrectable_event
);

  jj_rx_flit_if rx_port ();
  jj_dec_flit_if dec_port ();

  assign rx_port.valid     = in_valid;
  assign rx_port.flit      = in_flit;
  assign out_valid         = dec_port.valid;
  assign out_flit          = dec_port.flit;
  assign out_null          = dec_port.null_flit;
  assign out_corrected     = dec_port.corrected;
  assign out_uncorrectable = dec_port.uncorrectable;
  assign out_crc_take      = dec_port.crc_take;

  jj_fec_dec u_jj_fec_dec (
      .clk                (clk),
      .rst                (rst),
      .scan_en            (1'b0),
      .rx                 (rx_port.dst),
      .dec                (dec_port.src),
      .stage_en           (stage_en),
      .corrected_event    (corrected_event),
      .uncorrectable_event(uncorrectable_event)
  );

endmodule
