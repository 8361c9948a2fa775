// ============================================================================
// jj_flit_builder_flat.sv : Flat-port synthesis wrapper of the TX flit builder
// ============================================================================

module jj_flit_builder_flat
  import jj_pkg::*;
(
    input  logic       clk,
    input  logic       rst,
    input  logic       link_down,
    output logic [2:0] crc_stage_en,
    output logic       rs_en,

    // Payload interface
    input logic payload_valid,
    output logic payload_ready,
    input payload_t payload_data,

    // Replay interface
    input logic replay_new_ok,
    input seq_t replay_new_seq,
    output logic replay_new_take,
    output payload_t replay_new_payload,
    input logic replay_rep_valid,
    input seq_t replay_rep_seq,
    input payload_t replay_rep_payload,
    output logic replay_rep_take,

    // Enc interface
    output logic  enc_valid,
    output flit_t enc_flit,
    output logic  enc_replay,
    input  logic  enc_pop
);

  jj_payload_if payload ();
  assign payload.valid   = payload_valid;
  assign payload_ready   = payload.ready;
  assign payload.payload = payload_data;

  jj_replay_if replay ();
  assign replay.new_ok = replay_new_ok;
  assign replay.new_seq = replay_new_seq;
  assign replay_new_take = replay.new_take;
  assign replay_new_payload = replay.new_payload;
  assign replay.rep_valid = replay_rep_valid;
  assign replay.rep_seq = replay_rep_seq;
  assign replay.rep_payload = replay_rep_payload;
  assign replay_rep_take = replay.rep_take;

  jj_enc_flit_if enc ();
  assign enc_valid = enc.valid;
  assign enc_flit = enc.flit;
  assign enc_replay = enc.replay;
  assign enc.pop = enc_pop;

  jj_flit_builder u_unit (
      .clk(clk),
      .rst(rst),
      .link_down(link_down),
      .payload(payload.dst),
      .replay(replay.builder),
      .enc(enc.src),
      .crc_stage_en(crc_stage_en),
      .rs_en(rs_en)
  );

endmodule
