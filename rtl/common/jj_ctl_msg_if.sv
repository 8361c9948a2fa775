// ============================================================================
// jj_ctl_msg_if.sv : CONTROL message requests to the scheduler
// ============================================================================

interface jj_ctl_msg_if;
  import jj_pkg::*;

  // Request held until req_ready, when the message is stamped
  logic                         req_valid;
  ctl_type_e                    req_type;
  logic      [CTL_ARG_BITS-1:0] req_arg;
  logic                         req_ready;

  // The loaded request stays loaded through its next stamp
  logic                         req_again;

  // Width switch countdown under way, from the cycle after the take that
  // starts it up to the take of the switch flit
  logic                         countdown;

  modport pm(
      output req_valid,
      output req_type,
      output req_arg,
      output req_again,
      input req_ready,
      input countdown
  );
  modport sched(
      input req_valid,
      input req_type,
      input req_arg,
      input req_again,
      output req_ready,
      output countdown
  );
endinterface
