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
  // their way back from a bank. Flits at and above read_seq are marked in
  // present, in a bank or in the skid of their half.

  seq_t                  release_seq;
  seq_t                  read_seq;
  logic     [ DEPTH-1:0] present;
  logic     [ DEPTH-1:0] present_next;

  logic     [HALVES-1:0] skid_valid;
  index_t                skid_index    [HALVES];
  payload_t              skid_payload  [HALVES];

  payload_t              queue_payload;
  fill_t                 queue_count;

  logic     [       1:0] return_count;
  logic                  return_first;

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
  logic                  accept;
  logic                  direct;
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

  // The next flit to read goes straight to the output queue when it has room
  assign direct         = accept && store.wr_seq == read_seq && occupied < fill_t'(QUEUE_DEPTH);
  assign keep           = accept && !direct;
  assign bypass         = direct && occupied == '0;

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
  // One read takes the next flit and, from the other half, the one after it.
  // A half whose skid holds a flit is not read, so the skid drains first.

  index_t              read_index;
  index_t              second_index;
  logic                first_half;
  logic                first_awake;
  logic                second_awake;
  fill_t               room;
  logic                read_first;
  logic                read_second;
  logic   [HALVES-1:0] read_half;
  logic                read_ready;
  logic                second_ready;
  logic   [HALVES-1:0] half_ready;

  assign read_index = index_t'(read_seq);
  assign second_index = read_index + 1'b1;
  assign first_half = read_seq[0];
  assign first_awake = bank_ready[bank_of(read_index)];
  assign second_awake = bank_ready[bank_of(second_index)];
  assign room = fill_t'(QUEUE_DEPTH) - occupied;

  assign read_ready = present[read_index] && !skid_valid[first_half] && first_awake && room != '0;
  assign second_ready = read_ready && present[second_index] && !skid_valid[!first_half] &&
      second_awake && room >= fill_t'(2);
  assign read_first = !clear && read_ready;
  assign read_second = !clear && second_ready;

  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      read_half[half] = (read_first && first_half == 1'(half)) ||
          (read_second && first_half != 1'(half));
      half_ready[half] = (read_ready && first_half == 1'(half)) ||
          (second_ready && first_half != 1'(half));
    end
  end

  // ==========================================================================
  // Writes and skid
  // ==========================================================================
  // A half that is being read, or whose target bank was asleep, parks the
  // arrival in its skid. The skid writes in the next cycle, because a half
  // with a full skid is never read and its bank is then awake.

  logic [HALVES-1:0] drain;
  logic [HALVES-1:0] write_direct;
  logic [HALVES-1:0] to_skid;

  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      drain[half] = !clear && skid_valid[half] && !read_half[half] &&
          bank_ready[bank_of(skid_index[half])];
      write_direct[half] = keep && store.wr_seq[0] == 1'(half) && !skid_valid[half] &&
          !read_half[half] && bank_ready[bank_of(write_index)];
      to_skid[half] = keep && store.wr_seq[0] == 1'(half) && !write_direct[half];
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      skid_valid <= '0;
    end else begin
      for (int half = 0; half < HALVES; half++) begin
        if (to_skid[half]) begin
          skid_valid[half] <= 1'b1;
        end else if (drain[half]) begin
          skid_valid[half] <= 1'b0;
        end
      end
    end
  end

  // Each skid is written on its own gated clock, so its flops need no load
  // enable. A skid takes the arrival in every cycle in which it is empty or
  // can drain, parked or not, so its clock enable waits neither for the
  // sequence check of the arrival nor for the link-down clear.
  for (genvar half = 0; half < HALVES; half++) begin : g_skid
    logic     skid_open;
    logic     skid_clk;
    index_t   index_q;
    payload_t payload_q;

    assign skid_open = !skid_valid[half] || (!half_ready[half] && bank_ready[bank_of(
        skid_index[half]
    )]);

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

    assign skid_index[half]   = index_q;
    assign skid_payload[half] = payload_q;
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
        bank_access[bank_of(skid_index[half])] = 1'b1;
        bank_we[bank_of(skid_index[half])]     = 1'b1;
        bank_addr[bank_of(skid_index[half])]   = addr_of(skid_index[half]);
      end else if (write_direct[half]) begin
        bank_access[bank_of(write_index)] = 1'b1;
        bank_we[bank_of(write_index)]     = 1'b1;
        bank_addr[bank_of(write_index)]   = addr_of(write_index);
      end
    end
    if (read_first) begin
      bank_access[bank_of(read_index)] = 1'b1;
      bank_addr[bank_of(read_index)]   = addr_of(read_index);
    end
    if (read_second) begin
      bank_access[bank_of(second_index)] = 1'b1;
      bank_addr[bank_of(second_index)]   = addr_of(second_index);
    end
  end

  // A skid only ever holds a flit of its own half, so each bank selects
  // between the arrival and one skid.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_wdata
    localparam int unsigned HALF = bank % HALVES;

    assign bank_wdata[bank] = (drain[HALF] && bank_of(
        skid_index[HALF]
    ) == bank_t'(bank)) ? skid_payload[HALF] : store.wr_payload;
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

  // Each half returns from the bank of its row group, so only a half with
  // more than one bank needs a select.
  if (HALF_BANKS > 1) begin : g_return_group
    localparam int unsigned GROUP_BITS = $clog2(HALF_BANKS);

    logic [GROUP_BITS-1:0] return_group[HALVES];

    always_ff @(posedge clk) begin
      if (read_first) begin
        return_group[first_half] <= GROUP_BITS'(bank_of(read_index) >> 1);
      end
      if (read_second) begin
        return_group[!first_half] <= GROUP_BITS'(bank_of(second_index) >> 1);
      end
    end

    for (genvar half = 0; half < HALVES; half++) begin : g_return
      assign half_data[half] = bank_rdata[HALVES*return_group[half]+half];
    end
  end else begin : g_return_bank
    for (genvar half = 0; half < HALVES; half++) begin : g_return
      assign half_data[half] = bank_rdata[half];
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
  // Stored mark of the next arrival
  // ==========================================================================
  // The RX checker announces every data flit one cycle before its write, so
  // the present bit of that flit is looked up a cycle early and registered.
  // This keeps the 1-of-DEPTH select out of the path from the arrival to the
  // bank enables.

  index_t next_index;

  assign next_index = index_t'(store.next_seq);

  always_ff @(posedge clk) begin
    if (clear) begin
      stored_q <= 1'b0;
    end else begin
      stored_q <= (present[next_index] && !(read_first && read_index == next_index) &&
          !(read_second && second_index == next_index)) || (keep && write_index == next_index);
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

  seq_t              read_seq_next;
  fill_t             occupied_next;
  logic              arrival_direct;
  logic  [BANKS-1:0] live_next;

  always_comb begin
    present_next = present;
    if (read_first) begin
      present_next[read_index] = 1'b0;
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
