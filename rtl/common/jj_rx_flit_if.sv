// ============================================================================
// jj_rx_flit_if.sv : Destriped flit from lane receive
// ============================================================================

interface jj_rx_flit_if;
  import jj_pkg::*;

  logic  valid;
  flit_t flit;

  modport src(output valid, output flit);
  modport dst(input valid, input flit);
endinterface
