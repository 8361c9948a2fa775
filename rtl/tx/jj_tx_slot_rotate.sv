// ============================================================================
// jj_tx_slot_rotate.sv : Log-depth rotator of sixteen slots
// ============================================================================

module jj_tx_slot_rotate
  import jj_pkg::*;
(
    input  beat_t                          data_in,
    input  logic  [$clog2(BEAT_SLOTS)-1:0] amount,
    output beat_t                          data_out
);

  localparam int unsigned LEVELS = $clog2(BEAT_SLOTS);

  // Output slot k is input slot (k + amount) mod BEAT_SLOTS
  slot_t stage[LEVELS+1][BEAT_SLOTS];

  always_comb begin
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      stage[0][k] = data_in[k*SLOT_BITS+:SLOT_BITS];
    end
    for (int level = 0; level < LEVELS; level++) begin
      for (int k = 0; k < BEAT_SLOTS; k++) begin
        stage[level+1][k] = amount[level] ?
            stage[level][(k+(1<<level))%BEAT_SLOTS] : stage[level][k];
      end
    end
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      data_out[k*SLOT_BITS+:SLOT_BITS] = stage[LEVELS][k];
    end
  end

endmodule
