// ============================================================================
// jj_rob_if.sv : RX checker to reorder buffer
// ============================================================================

interface jj_rob_if;
  import jj_pkg::*;

  // Flit to deliver, in order or filling a hole
  logic     wr_valid;
  seq_t     wr_seq;
  payload_t wr_payload;

  // Data flit at the sequence stage, which may be written in the next cycle
  logic     next_valid;
  seq_t     next_seq;

  // Next sequence to release, and a write that could not be stored
  seq_t     rel_seq;
  logic     overflow;

  modport check(
      output wr_valid,
      output wr_seq,
      output wr_payload,
      output next_valid,
      output next_seq,
      input rel_seq,
      input overflow
  );
  modport rob(
      input wr_valid,
      input wr_seq,
      input wr_payload,
      input next_valid,
      input next_seq,
      output rel_seq,
      output overflow
  );
endinterface
