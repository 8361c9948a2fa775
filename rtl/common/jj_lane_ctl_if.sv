// ============================================================================
// jj_lane_ctl_if.sv : Power manager control of lane transmit and receive
// ============================================================================

interface jj_lane_ctl_if;
  import jj_pkg::*;

  // Transmit: width, lanes sending training, training word fields
  width_e                            tx_width;
  logic        [      MAX_LANES-1:0] tx_train;
  logic                              tx_live;
  depth_code_e                       tx_depth;
  logic                              tx_flits;

  // Receive: width, lane alignment, last training word fields seen
  width_e                            rx_width;
  logic        [      MAX_LANES-1:0] rx_aligned;
  logic                              rx_ts_valid;
  logic        [WIDTH_CODE_BITS-1:0] rx_ts_width;
  depth_code_e                       rx_ts_depth;
  logic                              rx_ts_live;

  modport pm(
      output tx_width,
      output tx_train,
      output tx_live,
      output tx_depth,
      output tx_flits,
      output rx_width,
      input rx_aligned,
      input rx_ts_valid,
      input rx_ts_width,
      input rx_ts_depth,
      input rx_ts_live
  );
  modport tx(input tx_width, input tx_train, input tx_live, input tx_depth, input tx_flits);
  modport rx(
      input rx_width,
      output rx_aligned,
      output rx_ts_valid,
      output rx_ts_width,
      output rx_ts_depth,
      output rx_ts_live
  );
endinterface
