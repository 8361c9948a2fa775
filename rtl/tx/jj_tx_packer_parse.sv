// ============================================================================
// jj_tx_packer_parse.sv : TX stream input, descriptor parse and framing
// ============================================================================

module jj_tx_packer_parse
  import jj_pkg::*;
#(
    parameter  int unsigned CLASSES      = 4,
    localparam int unsigned PARSE_STARTS = BEAT_SLOTS / PKT_SLOTS_MIN
) (
    input logic clk,
    input logic rst,

    input logic link_active,

    // TX stream
    input  logic [ BEAT_BITS-1:0] tx_tdata,
    input  logic [BEAT_SLOTS-1:0] tx_tkeep,
    input  logic [BEAT_SLOTS-1:0] tx_tsop,
    input  logic                  tx_tvalid,
    output logic                  tx_tready,

    // Slot FIFO write, ahead of the framing check
    input  logic                             room,
    output logic                             write,
    output beat_t                            write_beat,
    output logic  [  $clog2(BEAT_SLOTS)-1:0] write_offset,
    output logic  [$clog2(BEAT_SLOTS+1)-1:0] write_count,

    // Beat that passed the framing check, one cycle after its write
    output logic                                                    commit,
    output logic [$clog2(BEAT_SLOTS+1)-1:0]                         commit_count,
    output logic [        PARSE_STARTS-1:0]                         start_valid,
    output logic [        PARSE_STARTS-1:0][$clog2(BEAT_SLOTS)-1:0] start_offset,
    output logic [        PARSE_STARTS-1:0][                   1:0] start_class,
    output logic [        PARSE_STARTS-1:0][                   6:0] start_credits,

    // Parser state for the close rule and the power manager
    output logic boundary,
    output logic beat_waiting,
    output logic beat_held,

    // Fatal transaction-layer errors, held until flush
    output logic desc_error,
    output logic frame_error
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned POS_BITS = $clog2(BEAT_SLOTS + 1);
  localparam int unsigned INDEX_BITS = $clog2(BEAT_SLOTS);
  localparam int unsigned END_BITS = 9;
  localparam int unsigned PREFIX_LEVELS = $clog2(BEAT_SLOTS);

  typedef logic [POS_BITS-1:0] pos_t;
  typedef logic [END_BITS-1:0] end_t;

  // ==========================================================================
  // Stream input register
  // ==========================================================================

  logic                   fatal;
  logic                   discard;
  end_t                   remain;
  logic                   in_valid;
  beat_t                  in_data;
  logic  [BEAT_SLOTS-1:0] in_keep;
  logic  [BEAT_SLOTS-1:0] in_mark;
  logic                   in_take;

  assign fatal        = desc_error || frame_error;
  assign in_take      = in_valid && room;
  assign tx_tready    = !rst && link_active && !fatal && (!in_valid || room);
  assign beat_waiting = in_valid && in_keep[0] || commit && commit_count != '0;
  assign beat_held    = in_valid && |in_keep || commit && commit_count != '0;

  always_ff @(posedge clk) begin
    if (rst) begin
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
  pos_t                   keep_count;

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
  logic                  frame_fault;
  logic                  desc_fault;
  logic                  beat_drop;
  end_t                  remain_next;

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
  end

  // ==========================================================================
  // Parse state and fatal errors
  // ==========================================================================

  logic beat_fault;

  assign beat_fault   = !beat_drop && (frame_fault || desc_fault);
  assign write_beat   = in_data;
  assign write_offset = low[INDEX_BITS-1:0];
  assign write_count  = beat_drop ? '0 : write_end - low;

  // The slots are written before the framing check ends, and only the
  // commit a cycle later counts them. A faulty beat stops the packer until
  // the next flush, so its slots are never read.
  assign write        = in_take && !fatal && !beat_drop;

  always_ff @(posedge clk) begin
    if (rst) begin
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
  // Commit register
  // ==========================================================================
  // The boundary flag follows remain one cycle late, in step with the
  // committed slots.

  logic [PARSE_STARTS-1:0]                 found_valid;
  logic [PARSE_STARTS-1:0][INDEX_BITS-1:0] found_offset;
  logic [PARSE_STARTS-1:0][           1:0] found_class;
  logic [PARSE_STARTS-1:0][           6:0] found_credits;

  always_ff @(posedge clk) begin
    if (rst) begin
      commit   <= 1'b0;
      boundary <= 1'b1;
    end else begin
      commit   <= write && !beat_fault;
      boundary <= remain == '0;
    end
  end

  always_ff @(posedge clk) begin
    commit_count  <= write_count;
    start_valid   <= found_valid;
    start_offset  <= found_offset;
    start_class   <= found_class;
    start_credits <= found_credits;
  end

  // ==========================================================================
  // Packet starts in slot order
  // ==========================================================================
  // A prefix tree counts the starts below every slot, saturating at
  // PARSE_STARTS, in a thermometer code (bit m set for at least m + 1
  // starts). A valid beat holds at most PARSE_STARTS packet starts.

  // Saturating sum of two thermometer counts
  function automatic logic [PARSE_STARTS-1:0] count_join(input logic [PARSE_STARTS-1:0] lower,
                                                         input logic [PARSE_STARTS-1:0] upper);
    logic [  PARSE_STARTS:0] lower_at;
    logic [  PARSE_STARTS:0] upper_at;
    logic [PARSE_STARTS-1:0] sum;
    lower_at = {lower, 1'b1};
    upper_at = {upper, 1'b1};
    for (int m = 1; m <= PARSE_STARTS; m++) begin
      sum[m-1] = 1'b0;
      for (int a = 0; a <= m; a++) begin
        sum[m-1] = sum[m-1] | (lower_at[a] && upper_at[m-a]);
      end
    end
    return sum;
  endfunction

  logic [PARSE_STARTS-1:0] below   [PREFIX_LEVELS+1][BEAT_SLOTS];
  logic [  BEAT_SLOTS-1:0] rank_hit[ PARSE_STARTS];

  always_comb begin
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      below[0][s] = s > 0 ? PARSE_STARTS'(start[s-1]) : '0;
    end
    for (int level = 0; level < PREFIX_LEVELS; level++) begin
      for (int s = 0; s < BEAT_SLOTS; s++) begin
        below[level+1][s] = below[level][s];
        if (s >= (1 << level)) begin
          below[level+1][s] = count_join(below[level][s-(1<<level)], below[level][s]);
        end
      end
    end
    for (int s = 0; s < BEAT_SLOTS; s++) begin
      logic [PARSE_STARTS-1:0] rank;
      rank = below[PREFIX_LEVELS][s];
      rank_hit[0][s] = start[s] && !rank[0];
      for (int j = 1; j < PARSE_STARTS; j++) begin
        rank_hit[j][s] = start[s] && rank[j-1] && !rank[j];
      end
    end

    for (int j = 0; j < PARSE_STARTS; j++) begin
      found_valid[j]   = |rank_hit[j];
      found_offset[j]  = '0;
      found_class[j]   = '0;
      found_credits[j] = '0;
      for (int s = 0; s < BEAT_SLOTS; s++) begin
        if (rank_hit[j][s]) begin
          found_offset[j]  = found_offset[j] | (INDEX_BITS'(s) - low[INDEX_BITS-1:0]);
          found_class[j]   = found_class[j] | in_desc[s].cls;
          found_credits[j] = found_credits[j] | desc_credits(in_desc[s].len_m1);
        end
      end
    end
  end

endmodule
