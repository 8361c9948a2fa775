// ============================================================================
// jj_tx_packer_gate.sv : TX start queue, credit gate and flit assembly
// ============================================================================

module jj_tx_packer_gate
  import jj_pkg::*;
#(
    parameter  int unsigned CLASSES       = 4,
    parameter  int unsigned FIFO_SLOTS    = 64,
    localparam int unsigned PARSE_STARTS  = BEAT_SLOTS / PKT_SLOTS_MIN,
    localparam int unsigned WINDOW_STARTS = (FLIT_SLOTS + PKT_SLOTS_MIN - 1) / PKT_SLOTS_MIN,
    localparam int unsigned PTR_BITS      = $clog2(FIFO_SLOTS),
    localparam int unsigned QUEUE_DEPTH   = FIFO_SLOTS / PKT_SLOTS_MIN
) (
    input logic clk,
    input logic rst,

    // Committed beat and its packet starts
    input logic                                                    commit,
    input logic [$clog2(BEAT_SLOTS+1)-1:0]                         commit_count,
    input logic [            PTR_BITS-1:0]                         tail,
    input logic [        PARSE_STARTS-1:0]                         start_valid,
    input logic [        PARSE_STARTS-1:0][$clog2(BEAT_SLOTS)-1:0] start_offset,
    input logic [        PARSE_STARTS-1:0][                   1:0] start_class,
    input logic [        PARSE_STARTS-1:0][                   6:0] start_credits,
    input logic                                                    boundary,
    input logic                                                    beat_waiting,

    // Slot FIFO head
    output logic                             room,
    output logic  [            PTR_BITS-1:0] head,
    output logic  [$clog2(FIFO_SLOTS+1)-1:0] count,
    input  beat_t                            window,

    // Credits
    input  logic [CLASSES-1:0][CREDIT_BITS-1:0] avail,
    output logic [CLASSES-1:0][            8:0] consume,

    // Flit payload
    output logic     out_valid,
    input  logic     out_ready,
    output payload_t out_payload
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned POS_BITS = $clog2(FLIT_SLOTS + 1);
  localparam int unsigned COUNT_BITS = $clog2(FIFO_SLOTS + 1);
  localparam int unsigned QCOUNT_BITS = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned PKT_CREDIT_BITS = 7;
  localparam int unsigned CONSUME_BITS = 9;
  localparam int unsigned BUDGET_BITS = CREDIT_BITS + 2;

  typedef logic [PTR_BITS-1:0] ptr_t;
  typedef logic [POS_BITS-1:0] pos_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  typedef struct packed {
    ptr_t                       pos;
    logic [1:0]                 cls;
    logic [PKT_CREDIT_BITS-1:0] credits;
  } entry_t;

  entry_t                     queue       [  QUEUE_DEPTH];
  logic   [  QCOUNT_BITS-1:0] queue_count;
  logic                       emit;
  logic                       blocked;
  pos_t                       pop_count;

  // ==========================================================================
  // Packet starts in the flit window
  // ==========================================================================
  // Every queued start lies in the FIFO, so a start within FLIT_SLOTS of the
  // head is also within the fill.

  logic   [WINDOW_STARTS-1:0] found;
  pos_t                       found_pos   [WINDOW_STARTS];
  pos_t                       fill;
  count_t                     grow;

  assign fill = count >= count_t'(FLIT_SLOTS) ? pos_t'(FLIT_SLOTS) : pos_t'(count);
  assign grow = count + (commit ? count_t'(commit_count) : '0);
  assign room = grow <= count_t'(FIFO_SLOTS - BEAT_SLOTS);

  always_comb begin
    for (int j = 0; j < WINDOW_STARTS; j++) begin
      ptr_t offset;
      offset       = queue[j].pos - head;
      found[j]     = queue_count > QCOUNT_BITS'(j) && offset < ptr_t'(FLIT_SLOTS);
      found_pos[j] = pos_t'(offset);
    end
  end

  // ==========================================================================
  // Credit gate
  // ==========================================================================
  // The budget register holds avail of the last cycle less the consume of
  // the last cycle and of this one, because the credit manager subtracts a
  // consume one cycle after it leaves. A credit is therefore never spent
  // twice, and a return is used one cycle later. The gate then runs from
  // registers alone. The placed starts are always a prefix of the found
  // ones, so the partial sums need no found mask.

  logic [  BUDGET_BITS-1:0] budget      [        CLASSES];
  logic [ CONSUME_BITS-1:0] consume_reg [        CLASSES];
  logic [ CONSUME_BITS-1:0] consume_next[        CLASSES];
  logic [ CONSUME_BITS-1:0] partial     [WINDOW_STARTS+1] [CLASSES];
  logic [WINDOW_STARTS-1:0] fits;
  logic [WINDOW_STARTS-1:0] first_block;
  pos_t                     blocked_pos;

  always_comb begin
    logic admit_run;

    // Credits of the first n starts per class, as a balanced sum
    for (int c = 0; c < CLASSES; c++) begin
      logic [CONSUME_BITS-1:0] own[WINDOW_STARTS];
      for (int j = 0; j < WINDOW_STARTS; j++) begin
        own[j] = queue[j].cls == 2'(c) ? CONSUME_BITS'(queue[j].credits) : '0;
      end
      partial[0][c] = '0;
      partial[1][c] = own[0];
      partial[2][c] = own[0] + own[1];
      partial[3][c] = partial[2][c] + own[2];
      partial[4][c] = partial[2][c] + (own[2] + own[3]);
    end

    // Each start needs its own credits plus those of earlier starts of its class
    for (int j = 0; j < WINDOW_STARTS; j++) begin
      fits[j] = !found[j];
      for (int c = 0; c < CLASSES; c++) begin
        if (queue[j].cls == 2'(c) && !budget[c][BUDGET_BITS-1] &&
            BUDGET_BITS'(partial[j+1][c]) <= budget[c]) begin
          fits[j] = 1'b1;
        end
      end
    end

    admit_run = 1'b1;
    for (int j = 0; j < WINDOW_STARTS; j++) begin
      first_block[j] = admit_run && !fits[j];
      admit_run      = admit_run && fits[j];
    end
    blocked     = !admit_run;
    blocked_pos = '0;
    for (int j = 0; j < WINDOW_STARTS; j++) begin
      blocked_pos = blocked_pos | (first_block[j] ? found_pos[j] : '0);
    end
  end

  // ==========================================================================
  // Flit close rule
  // ==========================================================================
  // A flit closes full, or early with the pad code when its last packet is
  // complete and nothing else can join it: the next start lacks credits, or
  // the FIFO ends at a packet boundary and no beat is on its way.

  logic                   close;
  logic                   take_fill;
  logic [WINDOW_STARTS:0] pop_select;

  always_comb begin
    if (blocked) begin
      close = blocked_pos != '0;
    end else begin
      close = fill == pos_t'(FLIT_SLOTS) || (fill != '0 && boundary && !beat_waiting);
    end
    emit      = close && (!out_valid || out_ready) && !rst;
    take_fill = emit && !blocked;
    pop_count = !emit ? '0 : blocked ? blocked_pos : fill;

    // Starts placed, one-hot
    for (int n = 0; n <= WINDOW_STARTS; n++) begin
      logic all_found;
      all_found = (n == 0 || found[n-1]) && (n == WINDOW_STARTS || !found[n]);
      pop_select[n] = (n == 0 && !emit) || (take_fill && all_found);
      if (n < WINDOW_STARTS) begin
        pop_select[n] = pop_select[n] || (emit && first_block[n]);
      end
    end
  end

  // ==========================================================================
  // Head and count
  // ==========================================================================
  // Each pop amount has its own sum, so the gate result only drives the
  // final select.

  ptr_t   head_next;
  count_t count_next;

  always_comb begin
    head_next  = {PTR_BITS{!emit}} & head | {PTR_BITS{take_fill}} & (head + ptr_t'(fill));
    count_next = {COUNT_BITS{!emit}} & grow | {COUNT_BITS{take_fill}} & (grow - count_t'(fill));
    for (int j = 0; j < WINDOW_STARTS; j++) begin
      logic take_start;
      take_start = emit && first_block[j];
      head_next  = head_next | {PTR_BITS{take_start}} & (head + ptr_t'(found_pos[j]));
      count_next = count_next | {COUNT_BITS{take_start}} & (grow - count_t'(found_pos[j]));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head  <= '0;
      count <= '0;
    end else begin
      head  <= head_next;
      count <= count_next;
    end
  end

  // ==========================================================================
  // Credit consume and budget registers
  // ==========================================================================
  // Each number of placed starts has its own budget, so the gate result only
  // drives the final select.

  logic [BUDGET_BITS-1:0] budget_next[CLASSES];

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      consume_next[c] = '0;
      budget_next[c]  = '0;
      for (int n = 0; n <= WINDOW_STARTS; n++) begin
        logic [BUDGET_BITS-1:0] spent;
        spent           = BUDGET_BITS'(consume_reg[c]) + BUDGET_BITS'(partial[n][c]);
        consume_next[c] = consume_next[c] | (pop_select[n] ? partial[n][c] : '0);
        budget_next[c]  = budget_next[c] | (pop_select[n] ? BUDGET_BITS'(avail[c]) - spent : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      if (rst) begin
        consume_reg[c] <= '0;
        budget[c]      <= '0;
      end else begin
        consume_reg[c] <= consume_next[c];
        budget[c]      <= budget_next[c];
      end
    end
  end

  // The credit manager clears avail in a flush, so nothing is reported then
  for (genvar c = 0; c < CLASSES; c++) begin : g_consume
    assign consume[c] = rst ? '0 : consume_reg[c];
  end

  // ==========================================================================
  // Payload output register
  // ==========================================================================

  logic [FLIT_SLOTS-1:0] keep;

  always_comb begin
    for (int k = 0; k < FLIT_SLOTS; k++) begin
      keep[k] = !blocked && pos_t'(k) < fill;
      for (int j = 0; j < WINDOW_STARTS; j++) begin
        keep[k] = keep[k] || (first_block[j] && pos_t'(k) < found_pos[j]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else if (emit) begin
      out_valid <= 1'b1;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      for (int k = 0; k < FLIT_SLOTS; k++) begin
        out_payload[k*SLOT_BITS+:SLOT_BITS] <= keep[k] ? window[k*SLOT_BITS+:SLOT_BITS] : '0;
      end
    end
  end

  // ==========================================================================
  // Start queue
  // ==========================================================================
  // Placed starts leave the front and committed starts join behind the kept
  // ones. Each shift amount has its own candidate, so the gate result only
  // drives the final select.

  entry_t                   arrival          [PARSE_STARTS];
  logic   [QCOUNT_BITS-1:0] arrive_count;
  entry_t                   queue_next       [ QUEUE_DEPTH];
  logic   [QCOUNT_BITS-1:0] queue_count_next;

  always_comb begin
    arrive_count = '0;
    for (int i = 0; i < PARSE_STARTS; i++) begin
      arrival[i].pos     = tail + ptr_t'(start_offset[i]);
      arrival[i].cls     = start_class[i];
      arrival[i].credits = start_credits[i];
      arrive_count       = arrive_count + QCOUNT_BITS'(commit && start_valid[i]);
    end

    queue_count_next = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      queue_next[e] = '0;
    end
    for (int n = 0; n <= WINDOW_STARTS; n++) begin
      queue_count_next = queue_count_next |
          ({QCOUNT_BITS{pop_select[n]}} & (queue_count + arrive_count - QCOUNT_BITS'(n)));
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        entry_t                   candidate;
        logic   [QCOUNT_BITS-1:0] source;
        logic   [QCOUNT_BITS-1:0] fresh;
        source = QCOUNT_BITS'(e + n);
        fresh  = source - queue_count;
        if (source < queue_count && e + n < QUEUE_DEPTH) begin
          candidate = queue[(e+n)%QUEUE_DEPTH];
        end else if (fresh < QCOUNT_BITS'(PARSE_STARTS)) begin
          candidate = arrival[fresh[$clog2(PARSE_STARTS)-1:0]];
        end else begin
          candidate = '0;
        end
        queue_next[e] = queue_next[e] | (pop_select[n] ? candidate : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_count_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      queue[e] <= queue_next[e];
    end
  end

endmodule
