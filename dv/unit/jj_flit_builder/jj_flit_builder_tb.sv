// ============================================================================
// jj_flit_builder_tb.sv : Flat-port testbench top for jj_flit_builder
// ============================================================================

module jj_flit_builder_tb
  import jj_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic link_down,

    input  logic     payload_valid,
    output logic     payload_ready,
    input  payload_t payload,

    input  logic     new_ok,
    input  seq_t     new_seq,
    output logic     new_take,
    output payload_t new_payload,
    input  logic     rep_valid,
    input  seq_t     rep_seq,
    input  payload_t rep_payload,
    output logic     rep_take,

    output logic  enc_valid,
    output flit_t enc_flit,
    output logic  enc_replay,
    input  logic  enc_pop,

    output logic [2:0] crc_stage_en,
    output logic       rs_en
);

  jj_payload_if payload_port ();
  jj_replay_if replay_port ();
  jj_enc_flit_if enc_port ();

  assign payload_port.valid      = payload_valid;
  assign payload_port.payload    = payload;
  assign payload_ready           = payload_port.ready;

  assign replay_port.new_ok      = new_ok;
  assign replay_port.new_seq     = new_seq;
  assign replay_port.rep_valid   = rep_valid;
  assign replay_port.rep_seq     = rep_seq;
  assign replay_port.rep_payload = rep_payload;
  assign new_take                = replay_port.new_take;
  assign new_payload             = replay_port.new_payload;
  assign rep_take                = replay_port.rep_take;

  assign enc_valid               = enc_port.valid;
  assign enc_flit                = enc_port.flit;
  assign enc_replay              = enc_port.replay;
  assign enc_port.pop            = enc_pop;

  jj_flit_builder u_jj_flit_builder (
      .clk         (clk),
      .rst         (rst),
      .scan_en     (1'b0),
      .link_down   (link_down),
      .payload     (payload_port.dst),
      .replay      (replay_port.builder),
      .enc         (enc_port.src),
      .crc_stage_en(crc_stage_en),
      .rs_en       (rs_en)
  );

endmodule
