// ============================================================================
// jj_peer_if.sv : Trusted peer header fields from the RX checker
// ============================================================================

interface jj_peer_if;
  import jj_pkg::*;

  // Header of a flit that passed its CRC, in arrival order
  logic valid;
  hdr_t hdr;

  modport src(output valid, output hdr);
  modport dst(input valid, input hdr);
endinterface
