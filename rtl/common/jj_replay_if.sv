// ============================================================================
// jj_replay_if.sv : Flit builder to retry controller and replay buffer
// ============================================================================

interface jj_replay_if;
  import jj_pkg::*;

  // New flits: the builder takes sequence new_seq with its payload
  logic     new_ok;
  seq_t     new_seq;
  logic     new_take;
  payload_t new_payload;

  // Replays: a stored flit offered for retransmission
  logic     rep_valid;
  seq_t     rep_seq;
  payload_t rep_payload;
  logic     rep_take;

  modport builder(
      input new_ok,
      input new_seq,
      output new_take,
      output new_payload,
      input rep_valid,
      input rep_seq,
      input rep_payload,
      output rep_take
  );
  modport buffer(
      output new_ok,
      output new_seq,
      input new_take,
      input new_payload,
      output rep_valid,
      output rep_seq,
      output rep_payload,
      input rep_take
  );
endinterface
