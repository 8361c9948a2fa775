// ============================================================================
// jj_lane_ctl_if.sv : Power manager control of lane transmit and receive
// ============================================================================

interface jj_lane_ctl_if;
  import jj_pkg::*;

  // Transmit: width, lanes sending training, training word fields
  width_e                            tx_width;
  logic        [      MAX_LANES-1:0] tx_train;
  logic                              tx_live;
  logic                              tx_aligned;
  depth_code_e                       tx_depth;
  logic                              tx_flits;

  // Lanes that have sent a whole training sequence since their enable
  logic        [      MAX_LANES-1:0] tx_trained;

  // Transmit width switch: a granted change waits for its countdown while
  // tx_switch_arm is high, and tx_switch marks the take of the switch flit
  width_e                            tx_width_next;
  logic                              tx_switch_arm;
  logic                              tx_switch;
  seq_t                              tx_switch_seq;

  // Receive: width, lane alignment, last training word fields seen
  width_e                            rx_width;
  logic        [      MAX_LANES-1:0] rx_aligned;
  logic                              rx_ts_valid;
  logic        [WIDTH_CODE_BITS-1:0] rx_ts_width;
  depth_code_e                       rx_ts_depth;
  logic                              rx_ts_live;
  logic                              rx_ts_aligned;

  // Receive width switch: after a grant, trusted countdown headers place the
  // switch flit, rx_switch marks the destriper's change to rx_width_next and
  // rx_switch_seq_valid the recorded switch sequence number
  width_e                            rx_width_next;
  logic                              rx_switch_arm;
  logic                              rx_switch_placed;
  logic                              rx_switch;
  logic                              rx_switch_seq_valid;
  seq_t                              rx_switch_seq;

  modport pm(
      output tx_width,
      output tx_train,
      output tx_live,
      output tx_aligned,
      output tx_depth,
      output tx_flits,
      input tx_trained,
      output tx_width_next,
      output tx_switch_arm,
      input tx_switch,
      input tx_switch_seq,
      output rx_width,
      input rx_aligned,
      input rx_ts_valid,
      input rx_ts_width,
      input rx_ts_depth,
      input rx_ts_live,
      input rx_ts_aligned,
      output rx_width_next,
      output rx_switch_arm,
      input rx_switch_placed,
      input rx_switch,
      input rx_switch_seq_valid,
      input rx_switch_seq
  );
  modport tx(
      input tx_width,
      input tx_train,
      input tx_live,
      input tx_aligned,
      input tx_depth,
      input tx_flits,
      output tx_trained,
      input tx_width_next,
      input tx_switch_arm,
      output tx_switch,
      output tx_switch_seq
  );
  modport rx(
      input rx_width,
      output rx_aligned,
      output rx_ts_valid,
      output rx_ts_width,
      output rx_ts_depth,
      output rx_ts_live,
      output rx_ts_aligned,
      input rx_width_next,
      input rx_switch_arm,
      output rx_switch_placed,
      output rx_switch,
      output rx_switch_seq_valid,
      output rx_switch_seq
  );
endinterface
