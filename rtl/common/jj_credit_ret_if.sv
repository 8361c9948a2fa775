// ============================================================================
// jj_credit_ret_if.sv : Credit returns offered to the message scheduler
// ============================================================================

interface jj_credit_ret_if #(
    parameter int unsigned CLASSES = 4
);
  import jj_pkg::*;

  // Cumulative return divided by four, modulo 256, per class
  logic [CLASSES-1:0][CREDIT_VALUE_BITS-1:0] value;

  // Value differs from the one last stamped
  logic [CLASSES-1:0]                        changed;

  // A CREDIT of this class was stamped this cycle, with value[class]
  logic [CLASSES-1:0]                        sent;

  modport mgr(output value, output changed, input sent);
  modport sched(input value, input changed, output sent);
endinterface
