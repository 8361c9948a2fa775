// ============================================================================
// jj_stamp_if.sv : Late stamp ACK and MSG from the scheduler
// ============================================================================

interface jj_stamp_if;
  import jj_pkg::*;

  // Lane transmit stamps one wire flit per take, data or null
  logic take;
  logic data;

  // Fields for the flit stamped at the next take
  seq_t ack;
  msg_t msg;

  modport lane(output take, output data, input ack, input msg);
  modport sched(input take, input data, output ack, output msg);
endinterface
