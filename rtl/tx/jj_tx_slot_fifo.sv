// ============================================================================
// jj_tx_slot_fifo.sv : TX slot FIFO banked by slot position
// ============================================================================

module jj_tx_slot_fifo
  import jj_pkg::*;
#(
    parameter int unsigned FIFO_SLOTS = 64
) (
    input logic clk,
    input logic rst,

    // Write side, slots in bank order from bank tail mod BEAT_SLOTS
    input  logic                             write,
    input  beat_t                            write_data,
    input  logic  [$clog2(BEAT_SLOTS+1)-1:0] write_count,
    output logic                             room,
    output logic  [  $clog2(FIFO_SLOTS)-1:0] tail,

    // Read side, the row at the head in every bank
    input  logic  [$clog2(FLIT_SLOTS+1)-1:0] pop_count,
    output beat_t                            read_data,
    output logic  [  $clog2(FIFO_SLOTS)-1:0] head,
    output logic  [$clog2(FIFO_SLOTS+1)-1:0] count
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned BANKS = BEAT_SLOTS;
  localparam int unsigned ROWS = FIFO_SLOTS / BANKS;
  localparam int unsigned BANK_BITS = $clog2(BANKS);
  localparam int unsigned ROW_BITS = $clog2(ROWS);
  localparam int unsigned PTR_BITS = $clog2(FIFO_SLOTS);
  localparam int unsigned COUNT_BITS = $clog2(FIFO_SLOTS + 1);
  localparam int unsigned WRITE_BITS = $clog2(BEAT_SLOTS + 1);

  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [ROW_BITS-1:0] row_t;

  slot_t store[BANKS][ROWS];

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  logic [COUNT_BITS-1:0] push;

  assign push = write ? COUNT_BITS'(write_count) : '0;
  assign room = count <= COUNT_BITS'(FIFO_SLOTS - BEAT_SLOTS);

  always_ff @(posedge clk) begin
    if (rst) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      head  <= head + PTR_BITS'(pop_count);
      tail  <= tail + PTR_BITS'(push);
      count <= count + push - COUNT_BITS'(pop_count);
    end
  end

  // ==========================================================================
  // Bank write
  // ==========================================================================
  // A beat of up to BANKS slots writes every bank at most once, in the row of
  // the tail or the row after it.

  logic [BANKS-1:0] bank_write;
  row_t             write_row  [BANKS];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_t offset;
      offset        = bank_t'(b) - tail[BANK_BITS-1:0];
      bank_write[b] = write && WRITE_BITS'(offset) < write_count;
      write_row[b]  = tail[PTR_BITS-1:BANK_BITS] + row_t'(bank_t'(b) < tail[BANK_BITS-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        if (bank_write[b] && write_row[b] == row_t'(r)) begin
          store[b][r] <= write_data[b*SLOT_BITS+:SLOT_BITS];
        end
      end
    end
  end

  // ==========================================================================
  // Bank read
  // ==========================================================================

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      row_t read_row;
      read_row = head[PTR_BITS-1:BANK_BITS] + row_t'(bank_t'(b) < head[BANK_BITS-1:0]);
      read_data[b*SLOT_BITS+:SLOT_BITS] = store[b][read_row];
    end
  end

endmodule
