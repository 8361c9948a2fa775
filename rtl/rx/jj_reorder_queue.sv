// ============================================================================
// jj_reorder_queue.sv : Reorder output queue on gated entries
// ============================================================================

module jj_reorder_queue
  import jj_pkg::*;
#(
    parameter  int unsigned DEPTH      = 3,
    localparam int unsigned PLACE_BITS = $clog2(DEPTH),
    localparam int unsigned FILL_BITS  = PLACE_BITS + 1,
    localparam int unsigned HALVES     = 2
) (
    input logic clk,
    input logic scan_en,
    input logic clear,

    // Bank reads returning now, the first from half return_first
    input logic     [1:0] return_count,
    input logic           return_first,
    input payload_t       half_data   [HALVES],

    // Next flit in order, straight from the RX checker
    input logic     push_direct,
    input payload_t direct_payload,

    input  logic                     pop,
    output logic     [FILL_BITS-1:0] count,
    output payload_t                 head_payload
);

  typedef logic [PLACE_BITS-1:0] slot_t;
  typedef logic [FILL_BITS-1:0] fill_t;

  // Position a number of entries after slot, never more than one lap
  function automatic slot_t slot_after(input slot_t slot, input fill_t step);
    fill_t sum;
    sum = fill_t'(slot) + step;
    return slot_t'((sum >= fill_t'(DEPTH)) ? sum - fill_t'(DEPTH) : sum);
  endfunction

  payload_t entries     [DEPTH];
  slot_t    head;
  slot_t    tail;
  slot_t    second_slot;

  assign tail         = slot_after(head, count);
  assign second_slot  = slot_after(tail, fill_t'(1));
  assign head_payload = entries[head];

  // ==========================================================================
  // Entries
  // ==========================================================================
  // Returns enter in sequence order, then a direct flit, whose sequence is
  // always above the pair that was read before it. Each entry takes its
  // data straight from the half that returns it and is written on its own
  // gated clock, so its flops need no load enable. Every free entry is
  // clocked, written or not, so the clock enable comes from the head and
  // count registers alone.

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    logic                  take_first;
    logic                  take_second;
    logic     [HALVES-1:0] take_half;
    fill_t                 distance;
    logic                  free;
    logic                  entry_clk;
    payload_t              data_q;

    assign take_first = return_count != '0 && tail == slot_t'(entry);
    assign take_second = return_count == 2'd2 && second_slot == slot_t'(entry);
    assign distance = (slot_t'(entry) >= head) ? fill_t'(slot_t'(entry) - head) :
        fill_t'(entry) + fill_t'(DEPTH) - fill_t'(head);
    assign free = distance >= count;

    always_comb begin
      for (int half = 0; half < HALVES; half++) begin
        take_half[half] = (take_first && return_first == 1'(half)) ||
            (take_second && return_first != 1'(half));
      end
    end

    jj_clock_gate u_clock_gate (
        .clk      (clk),
        .en       (free),
        .test_en  (scan_en),
        .clk_gated(entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      if (take_half[0]) begin
        data_q <= half_data[0];
      end else if (take_half[1]) begin
        data_q <= half_data[1];
      end else begin
        data_q <= direct_payload;
      end
    end

    assign entries[entry] = data_q;
  end

  // ==========================================================================
  // Head and fill
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (clear) begin
      head  <= '0;
      count <= '0;
    end else begin
      head  <= slot_after(head, fill_t'(pop));
      count <= count + fill_t'(return_count) + fill_t'(push_direct) - fill_t'(pop);
    end
  end

endmodule
