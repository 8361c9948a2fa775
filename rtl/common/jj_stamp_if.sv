// ============================================================================
// jj_stamp_if.sv : Late stamp ACK and MSG from the scheduler
// ============================================================================

interface jj_stamp_if;
  import jj_pkg::*;

  // Lane transmit stamps one wire flit per take, data or null
  logic take;
  logic data;

  // The flit taken now starts where a training sequence may begin
  logic aligned;

  // Fields for the flit stamped at the next take
  seq_t ack;
  msg_t msg;

  // The flit stamped at the next take is the switch flit
  logic switch_flit;

  modport lane(output take, output data, output aligned, input ack, input msg, input switch_flit);
  modport sched(input take, input data, input aligned, output ack, output msg, output switch_flit);
endinterface
