// ============================================================================
// jj_train_if.sv : Training progress and link health to the state machine
// ============================================================================

interface jj_train_if #(
    parameter int unsigned LANES = 16
);
  import jj_pkg::*;

  // Far end framing and fields, frozen by its first flit
  logic                              peer_framed;
  logic                              peer_flits;
  logic        [WIDTH_CODE_BITS-1:0] peer_width;
  depth_code_e                       peer_depth;
  logic        [          LANES-1:0] peer_mask;

  // Training progress
  logic                              aligned_mark;
  logic                              peer_fresh;
  logic                              final_sequence;

  // Restart and retrain triggers
  logic                              train_timeout_hit;
  logic                              health_hit;
  logic                              crc_hit;
  logic                              ts_in_flits;
  logic                              peer_unaligned;

  modport ctl(
      output peer_framed,
      output peer_flits,
      output peer_width,
      output peer_depth,
      output peer_mask,
      output aligned_mark,
      output peer_fresh,
      output final_sequence,
      output train_timeout_hit,
      output health_hit,
      output crc_hit,
      output ts_in_flits,
      output peer_unaligned
  );
  modport pm(
      input peer_framed,
      input peer_flits,
      input peer_width,
      input peer_depth,
      input peer_mask,
      input aligned_mark,
      input peer_fresh,
      input final_sequence,
      input train_timeout_hit,
      input health_hit,
      input crc_hit,
      input ts_in_flits,
      input peer_unaligned
  );
endinterface
