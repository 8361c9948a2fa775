// ============================================================================
// jj_dec_flit_if.sv : Corrected flit from FEC decoder to RX checker
// ============================================================================

interface jj_dec_flit_if;
  import jj_pkg::flit_t;

  logic        valid;
  flit_t       flit;

  // Clean null flit, large engines bypassed
  logic        null_flit;

  // Codeword events of this flit
  logic  [1:0] corrected;
  logic        uncorrectable;

  // Neither clean null nor uncorrectable, so the CRC engine takes it. It is
  // a register output, because it opens the first CRC stage clock.
  logic        crc_take;

  modport src(
      output valid,
      output flit,
      output null_flit,
      output corrected,
      output uncorrectable,
      output crc_take
  );
  modport dst(
      input valid,
      input flit,
      input null_flit,
      input corrected,
      input uncorrectable,
      input crc_take
  );
endinterface
