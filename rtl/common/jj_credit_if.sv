// ============================================================================
// jj_credit_if.sv : Transmit credit gate to credit manager
// ============================================================================

interface jj_credit_if #(
    parameter int unsigned CLASSES = 4
);
  import jj_pkg::*;

  // Credits available to send, and credits taken by packets placed this cycle
  logic [CLASSES-1:0][CREDIT_BITS-1:0] avail;
  logic [CLASSES-1:0][            8:0] consume;

  modport gate(input avail, output consume);
  modport mgr(output avail, input consume);
endinterface
