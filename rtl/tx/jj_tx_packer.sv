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
    output logic frame_error,

    // Some slot taken from the TX stream is not yet handed on
    output logic slots_held
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned FIFO_SLOTS = 64;
  localparam int unsigned PTR_BITS = 6;
  localparam int unsigned COUNT_BITS = 7;
  localparam int unsigned POS_BITS = 5;
  localparam int unsigned END_BITS = 9;
  localparam int unsigned WINDOW_STARTS = 4;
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
  logic     [COUNT_BITS-1:0] count;

  logic                      out_valid;
  payload_t                  out_payload;

  assign flush           = rst || link_down;
  assign fatal           = desc_error || frame_error;
  assign payload.valid   = out_valid;
  assign payload.payload = out_payload;
  assign slots_held      = in_valid || count != '0 || out_valid;

  // ==========================================================================
  // Stream input register
  // ==========================================================================

  logic fifo_room;
  logic in_take;

  assign fifo_room = count <= COUNT_BITS'(WRITE_ROOM);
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
  // Read ahead of the FIFO head
  // ==========================================================================
  // The tags of two flits of slots are read from the current head, so the
  // window tags for the next cycle are a 16-way select by the pop count
  // instead of pointer arithmetic behind the credit gate. Slots written in
  // this cycle reach the window one cycle later. The slot data is read at the
  // head in the gate cycle and only feeds the payload register.

  localparam int unsigned AHEAD_SLOTS = 2 * FLIT_SLOTS;

  logic  [    AHEAD_SLOTS-1:0] ahead_start;
  logic  [    AHEAD_SLOTS-1:0] ahead_last;
  logic  [                1:0] ahead_class  [AHEAD_SLOTS];
  logic  [PKT_CREDIT_BITS-1:0] ahead_credits[AHEAD_SLOTS];
  slot_t                       window_data  [ FLIT_SLOTS];

  always_comb begin
    for (int j = 0; j < AHEAD_SLOTS; j++) begin
      ptr_t index;
      index            = ptr_add(head, PTR_BITS'(j));
      ahead_start[j]   = fifo_start[index] && COUNT_BITS'(j) < count;
      ahead_last[j]    = fifo_last[index];
      ahead_class[j]   = fifo_data[index][DESC_CLASS_LSB+:2];
      ahead_credits[j] = desc_credits(fifo_data[index][7:0]);
    end
    for (int k = 0; k < FLIT_SLOTS; k++) begin
      window_data[k] = fifo_data[ptr_add(head, PTR_BITS'(k))];
    end
  end

  // ==========================================================================
  // Flit window register
  // ==========================================================================

  logic [       FLIT_SLOTS:0] pop_select;
  logic [     FLIT_SLOTS-1:0] start_next;
  logic [     FLIT_SLOTS-1:0] last_next;
  logic [                1:0] class_next    [FLIT_SLOTS];
  logic [PKT_CREDIT_BITS-1:0] credits_next  [FLIT_SLOTS];
  pos_t                       pop_count;
  logic [     COUNT_BITS-1:0] count_left;
  pos_t                       fill_next;

  logic [     FLIT_SLOTS-1:0] window_start;
  logic [     FLIT_SLOTS-1:0] window_last;
  logic [                1:0] window_class  [FLIT_SLOTS];
  logic [PKT_CREDIT_BITS-1:0] window_credits[FLIT_SLOTS];
  pos_t                       window_fill;

  assign fill_next = count_left >= COUNT_BITS'(FLIT_SLOTS) ? pos_t'(FLIT_SLOTS) : pos_t'(count_left);

  always_ff @(posedge clk) begin
    if (flush) begin
      window_start <= '0;
      window_fill  <= '0;
    end else begin
      window_start <= start_next;
      window_fill  <= fill_next;
    end
  end

  always_ff @(posedge clk) begin
    window_last <= last_next;
    for (int k = 0; k < FLIT_SLOTS; k++) begin
      window_class[k]   <= class_next[k];
      window_credits[k] <= credits_next[k];
    end
  end

  // ==========================================================================
  // First four packet starts
  // ==========================================================================
  // A prefix tree counts the starts below every slot, saturating at four, in
  // a thermometer code (bit m set for at least m + 1 starts).

  localparam int unsigned PREFIX_LEVELS = $clog2(FLIT_SLOTS);

  // Saturating sum of two thermometer counts
  function automatic logic [WINDOW_STARTS-1:0] count_join(input logic [WINDOW_STARTS-1:0] lower,
                                                          input logic [WINDOW_STARTS-1:0] upper);
    logic [  WINDOW_STARTS:0] lower_at;
    logic [  WINDOW_STARTS:0] upper_at;
    logic [WINDOW_STARTS-1:0] sum;
    lower_at = {lower, 1'b1};
    upper_at = {upper, 1'b1};
    for (int m = 1; m <= WINDOW_STARTS; m++) begin
      sum[m-1] = 1'b0;
      for (int a = 0; a <= m; a++) begin
        sum[m-1] = sum[m-1] | (lower_at[a] && upper_at[m-a]);
      end
    end
    return sum;
  endfunction

  logic [  WINDOW_STARTS-1:0] below        [PREFIX_LEVELS+1] [FLIT_SLOTS];
  logic [  WINDOW_STARTS-1:0] found;
  logic [     FLIT_SLOTS-1:0] found_hit    [  WINDOW_STARTS];
  pos_t                       found_pos    [  WINDOW_STARTS];
  logic [                1:0] found_class  [  WINDOW_STARTS];
  logic [PKT_CREDIT_BITS-1:0] found_credits[  WINDOW_STARTS];
  logic [  WINDOW_STARTS-1:0] found_ends;

  always_comb begin
    for (int j = 0; j < WINDOW_STARTS; j++) begin
      found_hit[j] = '0;
    end
    for (int k = 0; k < FLIT_SLOTS; k++) begin
      below[0][k] = k > 0 ? {3'b000, window_start[k-1]} : '0;
    end
    for (int level = 0; level < PREFIX_LEVELS; level++) begin
      for (int k = 0; k < FLIT_SLOTS; k++) begin
        below[level+1][k] = below[level][k];
        if (k >= (1 << level)) begin
          below[level+1][k] = count_join(below[level][k-(1<<level)], below[level][k]);
        end
      end
    end
    for (int k = 0; k < FLIT_SLOTS; k++) begin
      logic [WINDOW_STARTS-1:0] rank;
      rank = below[PREFIX_LEVELS][k];
      found_hit[0][k] = window_start[k] && !rank[0];
      for (int j = 1; j < WINDOW_STARTS; j++) begin
        found_hit[j][k] = window_start[k] && rank[j-1] && !rank[j];
      end
    end

    for (int j = 0; j < WINDOW_STARTS; j++) begin
      found[j]         = |found_hit[j];
      found_pos[j]     = '0;
      found_class[j]   = '0;
      found_credits[j] = '0;
      found_ends[j]    = 1'b0;
      for (int k = 0; k < FLIT_SLOTS; k++) begin
        found_pos[j] = found_pos[j] | (found_hit[j][k] ? pos_t'(k) : '0);
        found_class[j] = found_class[j] | (found_hit[j][k] ? window_class[k] : '0);
        found_credits[j] = found_credits[j] | (found_hit[j][k] ? window_credits[k] : '0);
        if (k > 0) begin
          found_ends[j] = found_ends[j] | (found_hit[j][k] && window_last[k-1]);
        end
      end
    end
  end

  // ==========================================================================
  // Credit gate
  // ==========================================================================
  // The consume register reaches the credit manager one cycle late, so its
  // value is taken off avail for one cycle to avoid spending a credit twice.
  // Partial sums hold the credits of the first n starts per class, so the
  // compares need no class select ahead of them.

  logic    [ CONSUME_BITS-1:0] consume_reg  [        CLASSES];
  credit_t                     budget       [        CLASSES];
  logic    [ CONSUME_BITS-1:0] partial      [WINDOW_STARTS+1] [CLASSES];
  logic    [WINDOW_STARTS-1:0] fits;
  logic    [WINDOW_STARTS-1:0] admit;
  logic    [WINDOW_STARTS-1:0] first_block;
  logic                        blocked;
  pos_t                        blocked_pos;
  logic                        blocked_ends;

  always_comb begin
    logic admit_run;

    for (int c = 0; c < CLASSES; c++) begin
      budget[c]     = credit.avail[c] - CREDIT_BITS'(consume_reg[c]);
      partial[0][c] = '0;
    end
    for (int n = 1; n <= WINDOW_STARTS; n++) begin
      for (int c = 0; c < CLASSES; c++) begin
        partial[n][c] = partial[n-1][c];
        if (found[n-1] && found_class[n-1] == 2'(c)) begin
          partial[n][c] = partial[n-1][c] + CONSUME_BITS'(found_credits[n-1]);
        end
      end
    end

    // Each start needs its own credits plus those of earlier starts of its class
    for (int j = 0; j < WINDOW_STARTS; j++) begin
      logic [CLASSES-1:0] class_fits;
      for (int c = 0; c < CLASSES; c++) begin
        class_fits[c] = (CREDIT_BITS + 1)'(partial[j+1][c]) <= (CREDIT_BITS + 1)'(budget[c]);
      end
      fits[j] = !found[j];
      for (int c = 0; c < CLASSES; c++) begin
        if (found_class[j] == 2'(c) && class_fits[c]) begin
          fits[j] = 1'b1;
        end
      end
    end

    blocked      = 1'b0;
    blocked_pos  = '0;
    blocked_ends = 1'b0;
    for (int j = WINDOW_STARTS - 1; j >= 0; j--) begin
      if (!fits[j]) begin
        blocked      = 1'b1;
        blocked_pos  = found_pos[j];
        blocked_ends = found_ends[j];
      end
    end
    admit_run = 1'b1;
    for (int j = 0; j < WINDOW_STARTS; j++) begin
      first_block[j] = admit_run && !fits[j];
      admit_run      = admit_run && fits[j];
      admit[j]       = found[j] && admit_run;
    end
  end

  // ==========================================================================
  // Flit close rule
  // ==========================================================================
  // A flit closes full, or early with the pad code when its last packet is
  // complete and nothing else can join it: the next start lacks credits, or
  // the FIFO holds nothing beyond the window and the input register holds no
  // slot.

  logic fill_ends;
  logic fill_close;
  pos_t eligible;
  logic ends_packet;
  logic more_waiting;
  logic close;
  logic out_load;
  logic emit;

  always_comb begin
    fill_ends = 1'b0;
    for (int k = 0; k < FLIT_SLOTS; k++) begin
      if (pos_t'(k) + pos_t'(1) == window_fill) begin
        fill_ends = window_last[k];
      end
    end
    eligible = blocked ? blocked_pos : window_fill;
    ends_packet = blocked ? blocked_ends : fill_ends;
    more_waiting = count > COUNT_BITS'(window_fill) || (in_valid && in_keep[0]);

    // Both cases are decided before the credit compares
    fill_close = window_fill != '0 &&
        (window_fill == pos_t'(FLIT_SLOTS) || (fill_ends && !more_waiting));
    close = blocked ? |(first_block & found_ends) : fill_close;
    out_load = !out_valid || payload.ready;
    emit = close && out_load && !flush;
  end

  // ==========================================================================
  // Credit consume register
  // ==========================================================================
  // Admitted starts form a prefix, so each class takes one partial sum.

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      if (flush || !emit) begin
        consume_reg[c] <= '0;
      end else begin
        consume_reg[c] <= '0;
        for (int n = 1; n <= WINDOW_STARTS; n++) begin
          if (admit[n-1]) begin
            consume_reg[c] <= partial[n][c];
          end
        end
      end
    end
  end

  // The credit manager clears avail in a flush, so nothing is reported then
  for (genvar c = 0; c < CLASSES; c++) begin : g_credit_port
    assign credit.consume[c] = flush ? '0 : consume_reg[c];
    assign tx_credits[c*CREDIT_BITS+:CREDIT_BITS] = credit.avail[c];
  end

  // ==========================================================================
  // Window tags after the pop
  // ==========================================================================
  // The pop amount is kept one-hot from its sources, so the tag select needs
  // no adder behind the gate.


  always_comb begin
    for (int amount = 0; amount <= FLIT_SLOTS; amount++) begin
      pop_select[amount] = (amount == 0 && !emit) ||
          (emit && !blocked && window_fill == pos_t'(amount));
      if (amount < FLIT_SLOTS) begin
        for (int j = 0; j < WINDOW_STARTS; j++) begin
          pop_select[amount] = pop_select[amount] || (emit && first_block[j] && found_hit[j][amount]);
        end
      end
    end
    for (int k = 0; k < FLIT_SLOTS; k++) begin
      start_next[k]   = 1'b0;
      last_next[k]    = 1'b0;
      class_next[k]   = '0;
      credits_next[k] = '0;
      for (int amount = 0; amount <= FLIT_SLOTS; amount++) begin
        start_next[k] = start_next[k] || (pop_select[amount] && ahead_start[amount+k]);
        last_next[k] = last_next[k] || (pop_select[amount] && ahead_last[amount+k]);
        class_next[k] = class_next[k] | ({2{pop_select[amount]}} & ahead_class[amount+k]);
        credits_next[k] = credits_next[k] |
            ({PKT_CREDIT_BITS{pop_select[amount]}} & ahead_credits[amount+k]);
      end
    end
  end

  // ==========================================================================
  // Slot FIFO
  // ==========================================================================

  logic [COUNT_BITS-1:0] push_count;

  assign pop_count  = emit ? eligible : '0;
  assign push_count = beat_write ? COUNT_BITS'(write_count) : '0;

  // Pop candidates
  // Every possible pop is subtracted ahead of the gate result, and the
  // results are merged by AND-OR so that synthesis keeps them apart.
  logic [COUNT_BITS-1:0] count_grow;
  logic [COUNT_BITS-1:0] count_next;

  always_comb begin
    logic select_fill;
    count_grow = count + push_count;
    select_fill = emit && !blocked;
    count_next  = {COUNT_BITS{!emit}} & count_grow |
        {COUNT_BITS{select_fill}} & (count_grow - COUNT_BITS'(window_fill));
    count_left  = {COUNT_BITS{!emit}} & count |
        {COUNT_BITS{select_fill}} & (count - COUNT_BITS'(window_fill));
    for (int j = 0; j < WINDOW_STARTS; j++) begin
      logic select_start;
      select_start = emit && first_block[j];
      count_next   = count_next |
          {COUNT_BITS{select_start}} & (count_grow - COUNT_BITS'(found_pos[j]));
      count_left = count_left | {COUNT_BITS{select_start}} & (count - COUNT_BITS'(found_pos[j]));
    end
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      head  <= ptr_add(head, PTR_BITS'(pop_count));
      tail  <= ptr_add(tail, PTR_BITS'(push_count));
      count <= count_next;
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

  logic [FLIT_SLOTS-1:0] payload_keep;

  always_comb begin
    for (int k = 0; k < FLIT_SLOTS; k++) begin
      payload_keep[k] = !blocked && pos_t'(k) < window_fill;
      for (int j = 0; j < WINDOW_STARTS; j++) begin
        payload_keep[k] = payload_keep[k] || (first_block[j] && pos_t'(k) < found_pos[j]);
      end
    end
  end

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
        out_payload[k*SLOT_BITS+:SLOT_BITS] <= payload_keep[k] ? window_data[k] : '0;
      end
    end
  end

endmodule
