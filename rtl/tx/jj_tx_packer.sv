// ============================================================================
// jj_tx_packer.sv : TX slot FIFO, packet framing and credit gate
// ============================================================================

module jj_tx_packer
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input logic clk,
    input logic rst,

    // Link state from the power manager
    input logic link_active,
    input logic link_down,

    // TX stream
    input  logic [          BEAT_BITS-1:0] tx_tdata,
    input  logic [         BEAT_SLOTS-1:0] tx_tkeep,
    input  logic [         BEAT_SLOTS-1:0] tx_tsop,
    input  logic                           tx_tvalid,
    output logic                           tx_tready,
    output logic [CLASSES*CREDIT_BITS-1:0] tx_credits,

    // Credit gate and flit payload
    jj_credit_if.gate credit,
    jj_payload_if.src payload,

    // Fatal transaction-layer errors, held until link-down or reset
    output logic desc_error,
    output logic frame_error
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned FIFO_SLOTS = 48;
  localparam int unsigned PTR_BITS = 6;
  localparam int unsigned POS_BITS = 5;
  localparam int unsigned END_BITS = 9;
  localparam int unsigned WINDOW_STARTS = 4;
  localparam int unsigned RANK_BITS = 3;
  localparam int unsigned PKT_CREDIT_BITS = 7;
  localparam int unsigned CONSUME_BITS = 9;
  localparam int unsigned WRITE_ROOM = FIFO_SLOTS - BEAT_SLOTS;
  localparam int unsigned DESC_CLASS_LSB = 8;

  typedef logic [PTR_BITS-1:0] ptr_t;
  typedef logic [POS_BITS-1:0] pos_t;
  typedef logic [END_BITS-1:0] end_t;

  // Next position of a circular FIFO pointer
  function automatic ptr_t ptr_add(input ptr_t ptr, input logic [PTR_BITS-1:0] step);
    logic [PTR_BITS:0] sum;
    sum = {1'b0, ptr} + {1'b0, step};
    if (sum >= (PTR_BITS + 1)'(FIFO_SLOTS)) begin
      sum = sum - (PTR_BITS + 1)'(FIFO_SLOTS);
    end
    return sum[PTR_BITS-1:0];
  endfunction

  // ==========================================================================
  // Control state
  // ==========================================================================

  logic                      flush;
  logic                      fatal;
  logic                      discard;
  end_t                      remain;

  logic                      in_valid;
  beat_t                     in_data;
  logic     [BEAT_SLOTS-1:0] in_keep;
  logic     [BEAT_SLOTS-1:0] in_mark;

  slot_t                     fifo_data   [FIFO_SLOTS];
  logic     [FIFO_SLOTS-1:0] fifo_start;
  logic     [FIFO_SLOTS-1:0] fifo_last;
  ptr_t                      head;
  ptr_t                      tail;
  logic     [  PTR_BITS-1:0] count;

  logic                      out_valid;
  payload_t                  out_payload;

  assign flush           = rst || link_down;
  assign fatal           = desc_error || frame_error;
  assign payload.valid   = out_valid;
  assign payload.payload = out_payload;

  // ==========================================================================
  // Stream input register
  // ==========================================================================

  logic fifo_room;
  logic in_take;

  assign fifo_room = count <= PTR_BITS'(WRITE_ROOM);
  assign in_take   = in_valid && fifo_room;
  assign tx_tready = !flush && link_active && !fatal && (!in_valid || fifo_room);

  always_ff @(posedge clk) begin
    if (flush) begin
      in_valid <= 1'b0;
    end else if (tx_tvalid && tx_tready) begin
      in_valid <= 1'b1;
    end else if (in_take) begin
      in_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tx_tvalid && tx_tready) begin
      in_data <= tx_tdata;
      in_keep <= tx_tkeep;
      in_mark <= tx_tsop & tx_tkeep;
    end
  end

  // ==========================================================================
  // Descriptor fields of every input slot
  // ==========================================================================

  desc_t                  in_desc    [BEAT_SLOTS];
  end_t                   slot_end   [BEAT_SLOTS];
  logic  [BEAT_SLOTS-1:0] slot_pad;
  logic  [BEAT_SLOTS-1:0] slot_bad;
  logic  [  POS_BITS-1:0] keep_count;

  always_comb begin
    keep_count = '0;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      in_desc[s]  = desc_t'(in_data[s*SLOT_BITS+:DESC_BITS]);
      slot_end[s] = END_BITS'(s) + END_BITS'(in_desc[s].len_m1) + END_BITS'(1);
      slot_pad[s] = desc_is_pad(in_desc[s]);
      slot_bad[s] = !slot_pad[s] && !desc_is_valid(in_desc[s], CLASSES);
      keep_count  = keep_count + POS_BITS'(in_keep[s]);
    end
  end

  // ==========================================================================
  // Framing check against the start marks
  // ==========================================================================
  // Every start mark is checked in parallel against the length of the packet
  // before it, so no descriptor waits for another one in this stage.

  logic                  any_mark;
  pos_t                  first_mark;
  pos_t                  low;
  end_t                  expect_first;
  logic                  has_pad;
  pos_t                  pad_pos;
  pos_t                  range_end;
  pos_t                  write_end;
  logic [BEAT_SLOTS-1:0] mark;
  logic [BEAT_SLOTS-1:0] start;
  logic [BEAT_SLOTS-1:0] last;
  logic                  frame_fault;
  logic                  desc_fault;
  logic                  beat_drop;
  end_t                  remain_next;
  logic                  start_tail;
  pos_t                  write_count;

  always_comb begin
    any_mark   = |in_mark;
    first_mark = '0;
    for (int s = BEAT_SLOTS - 1; s >= 0; s--) begin
      if (in_mark[s]) begin
        first_mark = pos_t'(s);
      end
    end

    // Discard mode resumes at the first start mark
    low          = discard ? first_mark : '0;
    expect_first = discard ? END_BITS'(first_mark) : remain;
    beat_drop    = discard && !any_mark;

    // A pad code at a start mark ends the beat
    has_pad      = 1'b0;
    pad_pos      = '0;
    for (int s = BEAT_SLOTS - 1; s >= 0; s--) begin
      if (in_mark[s] && slot_pad[s] && pos_t'(s) >= low) begin
        has_pad = 1'b1;
        pad_pos = pos_t'(s);
      end
    end
    range_end = has_pad ? pad_pos + pos_t'(1) : keep_count;
    write_end = has_pad ? pad_pos : keep_count;

    for (int s = 0; s < BEAT_SLOTS; s++) begin
      mark[s]  = in_mark[s] && pos_t'(s) >= low && pos_t'(s) < range_end;
      start[s] = mark[s] && !slot_pad[s];
    end

    // First boundary of the beat
    frame_fault = 1'b0;
    for (int t = 0; t < BEAT_SLOTS; t++) begin
      if (mark[t] && END_BITS'(t) < expect_first) begin
        frame_fault = 1'b1;
      end
    end
    if (expect_first < END_BITS'(range_end)) begin
      for (int t = 0; t < BEAT_SLOTS; t++) begin
        if (END_BITS'(t) == expect_first && !mark[t]) begin
          frame_fault = 1'b1;
        end
      end
    end

    // Boundary after every packet that starts in the beat
    desc_fault = 1'b0;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      if (start[s]) begin
        if (slot_bad[s]) begin
          desc_fault = 1'b1;
        end
        for (int t = s + 1; t < BEAT_SLOTS; t++) begin
          if (mark[t] && END_BITS'(t) < slot_end[s]) begin
            frame_fault = 1'b1;
          end
          if (END_BITS'(t) == slot_end[s] && END_BITS'(t) < END_BITS'(range_end) && !mark[t]) begin
            frame_fault = 1'b1;
          end
        end
      end
    end

    // Slots of the open packet left for later beats. A valid beat has at
    // most one packet reaching past its end, so the terms can be ORed.
    remain_next = '0;
    if (has_pad) begin
      remain_next = '0;
    end else if (|start) begin
      for (int s = 0; s < BEAT_SLOTS; s++) begin
        if (start[s] && slot_end[s] >= END_BITS'(keep_count)) begin
          remain_next = remain_next | (slot_end[s] - END_BITS'(keep_count));
        end
      end
    end else begin
      remain_next = expect_first - END_BITS'(keep_count);
    end

    // Packet-end tags
    start_tail = !has_pad && remain_next == '0;
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      if (s + 1 < BEAT_SLOTS) begin
        last[s] = mark[s+1] || (pos_t'(s) + pos_t'(1) == keep_count && start_tail);
      end else begin
        last[s] = start_tail;
      end
    end

    write_count = beat_drop ? '0 : write_end - low;
  end

  // ==========================================================================
  // Parse state and fatal errors
  // ==========================================================================

  logic beat_fault;
  logic beat_write;

  assign beat_fault = !beat_drop && (frame_fault || desc_fault);
  assign beat_write = in_take && !fatal && !beat_drop && !beat_fault;

  always_ff @(posedge clk) begin
    if (flush) begin
      discard     <= 1'b1;
      remain      <= '0;
      desc_error  <= 1'b0;
      frame_error <= 1'b0;
    end else if (in_take && !fatal) begin
      if (beat_fault) begin
        desc_error  <= desc_fault;
        frame_error <= frame_fault;
      end else if (!beat_drop) begin
        discard <= 1'b0;
        remain  <= remain_next;
      end
    end
  end

  // ==========================================================================
  // Flit window at the FIFO head
  // ==========================================================================

  slot_t                  window_data  [FLIT_SLOTS];
  logic  [FLIT_SLOTS-1:0] window_start;
  logic  [FLIT_SLOTS-1:0] window_last;
  pos_t                   window_fill;

  always_comb begin
    window_fill = count >= PTR_BITS'(FLIT_SLOTS) ? pos_t'(FLIT_SLOTS) : pos_t'(count);
    for (int k = 0; k < FLIT_SLOTS; k++) begin
      ptr_t index;
      index           = ptr_add(head, PTR_BITS'(k));
      window_data[k]  = fifo_data[index];
      window_start[k] = fifo_start[index] && pos_t'(k) < window_fill;
      window_last[k]  = fifo_last[index];
    end
  end

  // ==========================================================================
  // Credit gate over the first four packet starts
  // ==========================================================================

  logic [  WINDOW_STARTS-1:0] found;
  pos_t                       found_pos    [WINDOW_STARTS];
  logic [                1:0] found_class  [WINDOW_STARTS];
  logic [PKT_CREDIT_BITS-1:0] found_credits[WINDOW_STARTS];
  logic [  WINDOW_STARTS-1:0] fits;
  logic [  WINDOW_STARTS-1:0] admit;
  logic                       blocked;
  pos_t                       blocked_pos;

  always_comb begin
    logic [RANK_BITS-1:0] rank;
    logic                 admit_run;
    rank = '0;
    for (int j = 0; j < WINDOW_STARTS; j++) begin
      found[j]         = 1'b0;
      found_pos[j]     = '0;
      found_class[j]   = '0;
      found_credits[j] = '0;
    end
    for (int k = 0; k < FLIT_SLOTS; k++) begin
      for (int j = 0; j < WINDOW_STARTS; j++) begin
        if (window_start[k] && rank == RANK_BITS'(j)) begin
          found[j]         = 1'b1;
          found_pos[j]     = pos_t'(k);
          found_class[j]   = window_data[k][DESC_CLASS_LSB+:2];
          found_credits[j] = desc_credits(window_data[k][7:0]);
        end
      end
      rank = rank + RANK_BITS'(window_start[k]);
    end

    // Each start needs its own credits plus those of earlier starts of its class
    for (int j = 0; j < WINDOW_STARTS; j++) begin
      logic    [CONSUME_BITS-1:0] need;
      credit_t                    avail;
      need = '0;
      for (int i = 0; i <= j; i++) begin
        if (found[i] && found_class[i] == found_class[j]) begin
          need = need + CONSUME_BITS'(found_credits[i]);
        end
      end
      avail = '0;
      for (int c = 0; c < CLASSES; c++) begin
        if (found_class[j] == 2'(c)) begin
          avail = credit.avail[c];
        end
      end
      fits[j] = !found[j] || (CREDIT_BITS + 1)'(need) <= (CREDIT_BITS + 1)'(avail);
    end

    blocked     = 1'b0;
    blocked_pos = '0;
    for (int j = WINDOW_STARTS - 1; j >= 0; j--) begin
      if (!fits[j]) begin
        blocked     = 1'b1;
        blocked_pos = found_pos[j];
      end
    end
    admit_run = 1'b1;
    for (int j = 0; j < WINDOW_STARTS; j++) begin
      admit_run = admit_run && fits[j];
      admit[j]  = found[j] && admit_run;
    end
  end

  // ==========================================================================
  // Flit close rule
  // ==========================================================================
  // A flit closes full, or early with the pad code when its last packet is
  // complete and nothing else can join it: the next start lacks credits, or
  // the FIFO is drained and the input register holds no slot.

  pos_t eligible;
  logic ends_packet;
  logic more_waiting;
  logic close;
  logic out_load;
  logic emit;

  always_comb begin
    eligible    = blocked ? blocked_pos : window_fill;
    ends_packet = 1'b0;
    for (int k = 0; k < FLIT_SLOTS; k++) begin
      if (pos_t'(k) + pos_t'(1) == eligible) begin
        ends_packet = window_last[k];
      end
    end
    more_waiting = !blocked && in_valid && in_keep[0];
    close = eligible != '0 && (eligible == pos_t'(FLIT_SLOTS) || (ends_packet && !more_waiting));
    out_load = !out_valid || payload.ready;
    emit = close && out_load && !flush;
  end

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      credit.consume[c] = '0;
      for (int j = 0; j < WINDOW_STARTS; j++) begin
        if (emit && admit[j] && found_class[j] == 2'(c)) begin
          credit.consume[c] = credit.consume[c] + CONSUME_BITS'(found_credits[j]);
        end
      end
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_credit_port
    assign tx_credits[c*CREDIT_BITS+:CREDIT_BITS] = credit.avail[c];
  end

  // ==========================================================================
  // Slot FIFO
  // ==========================================================================

  logic [PTR_BITS-1:0] pop_count;
  logic [PTR_BITS-1:0] push_count;

  assign pop_count  = emit ? PTR_BITS'(eligible) : '0;
  assign push_count = beat_write ? PTR_BITS'(write_count) : '0;

  always_ff @(posedge clk) begin
    if (flush) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      head  <= ptr_add(head, pop_count);
      tail  <= ptr_add(tail, push_count);
      count <= count - pop_count + push_count;
    end
  end

  // Entry e takes input slot low + ((e - tail) mod FIFO_SLOTS)
  always_ff @(posedge clk) begin
    for (int e = 0; e < FIFO_SLOTS; e++) begin
      ptr_t                          offset;
      logic [$clog2(BEAT_SLOTS)-1:0] source;
      offset = ptr_add(PTR_BITS'(e), PTR_BITS'(FIFO_SLOTS) - tail);
      source = offset[$clog2(BEAT_SLOTS)-1:0] + low[$clog2(BEAT_SLOTS)-1:0];
      if (beat_write && offset < PTR_BITS'(write_count)) begin
        fifo_data[e]  <= in_data[source*SLOT_BITS+:SLOT_BITS];
        fifo_start[e] <= start[source];
        fifo_last[e]  <= last[source];
      end
    end
  end

  // ==========================================================================
  // Payload output register
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (flush) begin
      out_valid <= 1'b0;
    end else if (emit) begin
      out_valid <= 1'b1;
    end else if (payload.ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      for (int k = 0; k < FLIT_SLOTS; k++) begin
        out_payload[k*SLOT_BITS+:SLOT_BITS] <= pos_t'(k) < eligible ? window_data[k] : '0;
      end
    end
  end

endmodule
