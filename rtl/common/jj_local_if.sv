// ============================================================================
// jj_local_if.sv : Local ACK and retry requests for the scheduler
// ============================================================================

interface jj_local_if;
  import jj_pkg::*;

  // Cumulative ACK, one below the next sequence to release
  seq_t ack;

  // Retry request from the hole tracker
  logic req_valid;
  logic req_go_back;
  seq_t req_seq;
  logic req_ready;

  modport rob(output ack);
  modport check(output req_valid, output req_go_back, output req_seq, input req_ready);
  modport sched(input ack, input req_valid, input req_go_back, input req_seq, output req_ready);
endinterface
