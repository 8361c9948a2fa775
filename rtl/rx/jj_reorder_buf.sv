// ============================================================================
// jj_reorder_buf.sv : Reorder store, in-order release and ACK
// ============================================================================

module jj_reorder_buf
  import jj_pkg::*;
#(
    parameter  int unsigned DEPTH      = 256,
    localparam int unsigned HALF_ROWS  = DEPTH / 2,
    localparam int unsigned BANK_WORDS = (HALF_ROWS < BANK_ROWS) ? HALF_ROWS : BANK_ROWS,
    localparam int unsigned HALF_BANKS = HALF_ROWS / BANK_WORDS,
    localparam int unsigned BANKS      = 2 * HALF_BANKS
) (
    input logic clk,
    input logic rst,
    input logic scan_en,
    input logic link_down,

    // Every bank asleep, from the power manager
    input logic sleep_all,

    jj_rob_if.rob     store,
    jj_local_if.rob   status,
    jj_payload_if.src stream,

    // Bank access enables one cycle late
    output logic [BANKS-1:0] bank_en
);

  localparam int unsigned INDEX_BITS = $clog2(DEPTH);
  localparam int unsigned ADDR_BITS = $clog2(BANK_WORDS);
  localparam int unsigned BANK_BITS = $clog2(BANKS);
  // A read in cycle T returns in T+1 and can leave in T+2, so three entries
  // keep one release per cycle.
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_BITS = $clog2(QUEUE_DEPTH);
  localparam int unsigned HALVES = 2;
  // Release reads take the port of a half in every other cycle, so a half
  // can fall behind only by the arrivals above one in two. Those come from
  // the selective replays of the four tracked holes of the RX checker.
  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned SKIDS = HALVES * SKID_DEPTH;

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [ADDR_BITS-1:0] addr_t;
  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [QUEUE_BITS:0] fill_t;

  // Sequence bit 0 picks the half, the row bits above it the bank and word
  function automatic bank_t bank_of(input index_t index);
    return bank_t'(((32'(index) >> 1) >> ADDR_BITS) * HALVES + 32'(index[0]));
  endfunction

  function automatic addr_t addr_of(input index_t index);
    return addr_t'(index >> 1);
  endfunction

  logic clear;

  assign clear = rst || link_down;

  // ==========================================================================
  // State
  // ==========================================================================
  // Flits from release_seq up to read_seq are in the output queue or on
  // their way back from a bank or skid entry. Flits at and above read_seq
  // are marked in present, in a bank or in a skid entry of their half.

  seq_t                  release_seq;
  seq_t                  read_seq;
  logic     [ DEPTH-1:0] present;
  logic     [ DEPTH-1:0] present_next;

  logic     [ SKIDS-1:0] skid_valid;
  index_t                skid_index     [SKIDS];
  payload_t              skid_payload   [SKIDS];

  payload_t              queue_payload;
  fill_t                 queue_count;

  logic     [       1:0] return_count;
  logic                  return_first;
  logic     [ SKIDS-1:0] return_hit;

  seq_t                  read_seq_next;
  fill_t                 occupied_next;
  logic                  arrival_direct;

  logic     [ BANKS-1:0] sleep_q;
  logic     [ BANKS-1:0] sleep_prev;
  logic     [ BANKS-1:0] bank_sleep;
  logic     [ BANKS-1:0] bank_ready;

  // ==========================================================================
  // Arrival
  // ==========================================================================
  // The checker sends only new flits and hole fills inside the window, so a
  // dropped write here means a fault upstream. A write beyond DEPTH is
  // reported as overflow, which the checker turns into a go-back.

  seq_t                  offset;
  seq_t                  queued;
  logic                  behind;
  logic                  beyond;
  logic                  held;
  logic                  stored_q;
  logic                  follow_q;
  logic     [HALVES-1:0] park_q;
  logic                  accept;
  logic                  direct;
  logic                  read_first;
  logic                  read_second;
  logic                  keep;
  logic                  bypass;
  logic                  pop;
  logic                  queue_pop;
  fill_t                 occupied;
  index_t                write_index;

  assign write_index    = index_t'(store.wr_seq);
  assign offset         = store.wr_seq - release_seq;
  assign queued         = read_seq - release_seq;
  assign behind         = offset[SEQ_BITS-1];
  assign beyond         = !behind && offset >= seq_t'(DEPTH);
  assign held           = offset < queued || stored_q;
  assign accept         = store.wr_valid && !clear && !behind && !beyond && !held;
  assign occupied       = queue_count + fill_t'(return_count);

  // The next flit to read goes straight to the output queue when it has
  // room. It leaves in the same cycle only when no read of the flits after
  // it starts with it.
  assign direct         = accept && store.wr_seq == read_seq && occupied < fill_t'(QUEUE_DEPTH);
  assign keep           = accept && !direct;
  assign bypass         = direct && occupied == '0 && !read_first;

  // ==========================================================================
  // Output stream
  // ==========================================================================

  assign stream.valid   = !clear && (queue_count != '0 || bypass);
  assign stream.payload = (queue_count != '0) ? queue_payload : store.wr_payload;
  assign pop            = stream.valid && stream.ready;
  assign queue_pop      = pop && queue_count != '0;

  assign status.ack     = release_seq - 1'b1;
  assign store.rel_seq  = release_seq;

  // ==========================================================================
  // Bank access rule
  // ==========================================================================
  // A bank is accessed only when it is awake and was awake in the previous
  // cycle, so a bank that wakes for an arrival takes the flit through the
  // skid.

  assign bank_ready     = ~(sleep_q | sleep_prev);

  // ==========================================================================
  // Release reads
  // ==========================================================================
  // One read takes the next flit and, from the other half, the one after it,
  // each from its bank or from the skid entry that still holds it. A read
  // has the port of its half before any write. After a hole, follow_q marks
  // an announced arrival at read_seq with the flit after it stored, and the
  // reads then start one place further on in the arrival cycle, so the held
  // flits leave right behind the arrival. Those reads count only if the
  // arrival is taken. A half whose skid is full and has an arrival to park
  // is not read from its bank.

  index_t              read_index;
  index_t              after_index;
  index_t              after_next;
  index_t              first_index;
  index_t              second_index;
  logic                first_half;
  logic                first_present;
  logic                second_present;
  logic   [ SKIDS-1:0] first_hit;
  logic   [ SKIDS-1:0] second_hit;
  logic                first_skid;
  logic                second_skid;
  logic                first_awake;
  logic                second_awake;
  logic   [HALVES-1:0] skid_full;
  logic   [HALVES-1:0] blocked;
  fill_t               room;
  fill_t               first_room;
  logic                first_ready;
  logic                second_ready;
  logic                confirm;
  logic   [HALVES-1:0] read_half;

  assign read_index = index_t'(read_seq);
  assign after_index = read_index + 1'b1;
  assign after_next = read_index + index_t'(2);
  assign first_index = follow_q ? after_index : read_index;
  assign second_index = follow_q ? after_next : after_index;
  assign first_half = first_index[0];
  assign first_present = follow_q ? present[after_index] : present[read_index];
  assign second_present = follow_q ? present[after_next] : present[after_index];
  assign room = fill_t'(QUEUE_DEPTH) - occupied;
  assign first_room = fill_t'(1) + fill_t'(follow_q);

  always_comb begin
    for (int entry = 0; entry < SKIDS; entry++) begin
      first_hit[entry]  = skid_valid[entry] && skid_index[entry] == first_index;
      second_hit[entry] = skid_valid[entry] && skid_index[entry] == second_index;
    end
    for (int half = 0; half < HALVES; half++) begin
      skid_full[half] = &skid_valid[half*SKID_DEPTH+:SKID_DEPTH];
      blocked[half]   = skid_full[half] && park_q[half];
    end
  end

  assign first_skid = |first_hit;
  assign second_skid = |second_hit;

  assign first_awake = bank_ready[bank_of(first_index)] && !blocked[first_half];
  assign second_awake = bank_ready[bank_of(second_index)] && !blocked[!first_half];
  assign first_ready = !clear && first_present && room >= first_room && (first_skid || first_awake);
  assign second_ready = first_ready && second_present && room > first_room &&
      (second_skid || second_awake);

  assign confirm = !follow_q || direct;
  assign read_first = first_ready && confirm;
  assign read_second = second_ready && confirm;

  // A read takes the port of its half even when the arrival it follows is
  // not taken, so the port use comes from registers alone
  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      read_half[half] = (first_ready && !first_skid && first_half == 1'(half)) ||
          (second_ready && !second_skid && first_half != 1'(half));
    end
  end

  // ==========================================================================
  // Writes and skid
  // ==========================================================================
  // A half that is not read drains one skid entry, or else writes the
  // arrival directly. An arrival that finds its half busy or its bank not
  // ready is parked in a free skid entry, or in the one draining. Entries
  // that a read takes in this cycle never drain.

  logic     [ SKIDS-1:0] drain_ok;
  logic     [ SKIDS-1:0] drain_pick;
  logic     [ SKIDS-1:0] park_pick;
  logic     [ SKIDS-1:0] read_taken;
  logic     [HALVES-1:0] drain;
  logic     [HALVES-1:0] write_direct;
  logic     [HALVES-1:0] to_skid;
  index_t                drain_index  [HALVES];
  payload_t              drain_payload[HALVES];

  always_comb begin
    for (int entry = 0; entry < SKIDS; entry++) begin
      drain_ok[entry] = skid_valid[entry] && !first_hit[entry] && !second_hit[entry] &&
          bank_ready[bank_of(skid_index[entry])];
    end

    // Lowest entry of each half
    for (int half = 0; half < HALVES; half++) begin
      logic drain_found;
      logic park_found;
      drain_found         = 1'b0;
      park_found          = 1'b0;
      drain_index[half]   = '0;
      drain_payload[half] = '0;
      for (int slot = 0; slot < SKID_DEPTH; slot++) begin
        drain_pick[half*SKID_DEPTH+slot] = !clear && !read_half[half] &&
            drain_ok[half*SKID_DEPTH+slot] && !drain_found;
        drain_found = drain_found || drain_ok[half*SKID_DEPTH+slot];
        park_pick[half*SKID_DEPTH+slot] = (!skid_valid[half*SKID_DEPTH+slot] ||
            drain_pick[half*SKID_DEPTH+slot]) && !park_found;
        park_found = park_found || park_pick[half*SKID_DEPTH+slot];
        if (drain_pick[half*SKID_DEPTH+slot]) begin
          drain_index[half]   = skid_index[half*SKID_DEPTH+slot];
          drain_payload[half] = skid_payload[half*SKID_DEPTH+slot];
        end
      end
      drain[half] = !clear && !read_half[half] && drain_found;
      write_direct[half] = keep && store.wr_seq[0] == 1'(half) && !read_half[half] &&
          !drain[half] && bank_ready[bank_of(write_index)];
      to_skid[half] = keep && store.wr_seq[0] == 1'(half) && !write_direct[half];
    end

    read_taken = (read_first ? first_hit : '0) | (read_second ? second_hit : '0);
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      skid_valid <= '0;
    end else begin
      for (int half = 0; half < HALVES; half++) begin
        for (int slot = 0; slot < SKID_DEPTH; slot++) begin
          if (to_skid[half] && park_pick[half*SKID_DEPTH+slot]) begin
            skid_valid[half*SKID_DEPTH+slot] <= 1'b1;
          end else if (drain_pick[half*SKID_DEPTH+slot] || read_taken[half*SKID_DEPTH+slot]) begin
            skid_valid[half*SKID_DEPTH+slot] <= 1'b0;
          end
        end
      end
    end
  end

  // Each skid entry is written on its own gated clock, so its flops need no
  // load enable. The entry that would park an arrival of its half is
  // clocked whenever an arrival that cannot go straight to the output queue
  // was announced, so its clock enable waits neither for the sequence check
  // of the arrival nor for the link-down clear.
  for (genvar entry = 0; entry < SKIDS; entry++) begin : g_skid
    localparam int unsigned HALF = entry / SKID_DEPTH;

    logic     skid_open;
    logic     skid_clk;
    index_t   index_q;
    payload_t payload_q;

    assign skid_open = park_q[HALF] && park_pick[entry];

    jj_clock_gate u_clock_gate (
        .clk      (clk),
        .en       (skid_open),
        .test_en  (scan_en),
        .clk_gated(skid_clk)
    );

    always_ff @(posedge skid_clk) begin
      index_q   <= write_index;
      payload_q <= store.wr_payload;
    end

    assign skid_index[entry]   = index_q;
    assign skid_payload[entry] = payload_q;
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  logic     [BANKS-1:0] bank_access;
  logic     [BANKS-1:0] bank_we;
  addr_t                bank_addr   [BANKS];
  payload_t             bank_wdata  [BANKS];
  payload_t             bank_rdata  [BANKS];

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_access[bank] = 1'b0;
      bank_we[bank]     = 1'b0;
      bank_addr[bank]   = '0;
    end
    for (int half = 0; half < HALVES; half++) begin
      if (drain[half]) begin
        bank_access[bank_of(drain_index[half])] = 1'b1;
        bank_we[bank_of(drain_index[half])]     = 1'b1;
        bank_addr[bank_of(drain_index[half])]   = addr_of(drain_index[half]);
      end else if (write_direct[half]) begin
        bank_access[bank_of(write_index)] = 1'b1;
        bank_we[bank_of(write_index)]     = 1'b1;
        bank_addr[bank_of(write_index)]   = addr_of(write_index);
      end
    end
    if (first_ready && !first_skid) begin
      bank_access[bank_of(first_index)] = 1'b1;
      bank_addr[bank_of(first_index)]   = addr_of(first_index);
    end
    if (second_ready && !second_skid) begin
      bank_access[bank_of(second_index)] = 1'b1;
      bank_addr[bank_of(second_index)]   = addr_of(second_index);
    end
  end

  // A half writes either its draining entry or the arrival
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_wdata
    localparam int unsigned HALF = bank % HALVES;

    assign bank_wdata[bank] = drain[HALF] ? drain_payload[HALF] : store.wr_payload;
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    jj_sram_sp #(
        .WORDS      (BANK_WORDS),
        .WIDTH      (PAYLOAD_BITS),
        .SLICE_WIDTH(BEAT_BITS / 8)
    ) u_sram (
        .clk  (clk),
        .en   (bank_access[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank]),
        .sleep(sleep_q[bank])
    );
  end

  // The output copy feeds only the activity counters. It is registered so
  // that the arrival compare never reaches an output port.
  always_ff @(posedge clk) begin
    if (rst) begin
      bank_en <= '0;
    end else begin
      bank_en <= bank_access;
    end
  end

  // ==========================================================================
  // Read return
  // ==========================================================================

  payload_t half_data   [HALVES];
  logic     push_direct;

  always_ff @(posedge clk) begin
    if (clear) begin
      return_count <= '0;
    end else begin
      return_count <= 2'(read_first) + 2'(read_second);
    end
  end

  always_ff @(posedge clk) begin
    if (read_first) begin
      return_first <= first_half;
    end
  end

  // A read taken from a skid entry returns from that entry, which is free
  // from this edge on but is written at the earliest at the next one
  always_ff @(posedge clk) begin
    return_hit <= read_taken;
  end

  // Each half returns from the bank of its row group, so only a half with
  // more than one bank needs a select.
  payload_t bank_data[HALVES];

  if (HALF_BANKS > 1) begin : g_return_group
    localparam int unsigned GROUP_BITS = $clog2(HALF_BANKS);

    logic [GROUP_BITS-1:0] return_group[HALVES];

    always_ff @(posedge clk) begin
      if (read_first) begin
        return_group[first_half] <= GROUP_BITS'(bank_of(first_index) >> 1);
      end
      if (read_second) begin
        return_group[!first_half] <= GROUP_BITS'(bank_of(second_index) >> 1);
      end
    end

    for (genvar half = 0; half < HALVES; half++) begin : g_return
      assign bank_data[half] = bank_rdata[HALVES*return_group[half]+half];
    end
  end else begin : g_return_bank
    for (genvar half = 0; half < HALVES; half++) begin : g_return
      assign bank_data[half] = bank_rdata[half];
    end
  end

  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      logic     from_skid;
      payload_t skid_data;
      from_skid = 1'b0;
      skid_data = '0;
      for (int slot = 0; slot < SKID_DEPTH; slot++) begin
        from_skid = from_skid || return_hit[half*SKID_DEPTH+slot];
        skid_data = skid_data | (return_hit[half*SKID_DEPTH+slot] ?
            skid_payload[half*SKID_DEPTH+slot] : '0);
      end
      half_data[half] = from_skid ? skid_data : bank_data[half];
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================

  assign push_direct = direct && !(bypass && pop);

  jj_reorder_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk           (clk),
      .scan_en       (scan_en),
      .clear         (clear),
      .return_count  (return_count),
      .return_first  (return_first),
      .half_data     (half_data),
      .push_direct   (push_direct),
      .direct_payload(store.wr_payload),
      .pop           (queue_pop),
      .count         (queue_count),
      .head_payload  (queue_payload)
  );

  // ==========================================================================
  // Marks of the next arrival
  // ==========================================================================
  // The RX checker announces every data flit one cycle before its write, so
  // the present bits of that flit and of the one after it are looked up a
  // cycle early and registered. This keeps the 1-of-DEPTH select out of the
  // path from the arrival to the bank enables.

  index_t next_index;
  index_t next_after;
  logic   stored_next;
  logic   follow_next;

  assign next_index = index_t'(store.next_seq);
  assign next_after = next_index + 1'b1;
  assign stored_next = (present[next_index] && !(read_first && first_index == next_index) &&
      !(read_second && second_index == next_index)) || (keep && write_index == next_index);
  assign follow_next = store.next_valid && store.next_seq == read_seq_next && !stored_next &&
      (present[next_after] || (keep && write_index == next_after));

  always_ff @(posedge clk) begin
    if (clear) begin
      stored_q <= 1'b0;
      follow_q <= 1'b0;
      park_q   <= '0;
    end else begin
      stored_q <= stored_next;
      follow_q <= follow_next;
      for (int half = 0; half < HALVES; half++) begin
        park_q[half] <= store.next_valid && store.next_seq[0] == 1'(half) && !arrival_direct;
      end
    end
  end

  // ==========================================================================
  // Sequence state
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (clear) begin
      release_seq    <= '0;
      read_seq       <= '0;
      store.overflow <= 1'b0;
    end else begin
      release_seq    <= release_seq + seq_t'(pop);
      read_seq       <= read_seq + seq_t'(direct) + seq_t'(read_first) + seq_t'(read_second);
      store.overflow <= store.wr_valid && beyond;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      present <= '0;
    end else begin
      present <= present_next;
    end
  end

  // ==========================================================================
  // Bank sleep
  // ==========================================================================
  // The sleep of the next cycle is decided here and registered, so the sleep
  // pins never see the arrival compare. A bank is awake while it holds a
  // flit, and from one cycle ahead for an announced arrival that will not go
  // straight to the output queue.

  logic [BANKS-1:0] live_next;

  always_comb begin
    present_next = present;
    if (read_first) begin
      present_next[first_index] = 1'b0;
    end
    if (read_second) begin
      present_next[second_index] = 1'b0;
    end
    if (keep) begin
      present_next[write_index] = 1'b1;
    end
  end

  assign read_seq_next = read_seq + seq_t'(direct) + seq_t'(read_first) + seq_t'(read_second);
  assign occupied_next = queue_count + fill_t'(return_count) + fill_t'(push_direct) -
      fill_t'(queue_pop) + fill_t'(read_first) + fill_t'(read_second);
  assign arrival_direct = store.next_seq == read_seq_next && occupied_next < fill_t'(QUEUE_DEPTH);

  always_comb begin
    live_next = '0;
    for (int i = 0; i < DEPTH; i++) begin
      live_next[bank_of(index_t'(i))] = live_next[bank_of(index_t'(i))] | present_next[i];
    end
    if (store.next_valid && !arrival_direct) begin
      live_next[bank_of(index_t'(store.next_seq))] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      sleep_q    <= '1;
      sleep_prev <= '1;
    end else begin
      sleep_q    <= ~live_next | {BANKS{sleep_all}};
      sleep_prev <= sleep_q;
    end
  end

  assign bank_sleep = sleep_q;

endmodule
