// ============================================================================
// jj_payload_if.sv : Flit payload handshake between units
// ============================================================================

interface jj_payload_if;
  import jj_pkg::*;

  logic     valid;
  logic     ready;
  payload_t payload;

  modport src(output valid, output payload, input ready);
  modport dst(input valid, input payload, output ready);
endinterface
