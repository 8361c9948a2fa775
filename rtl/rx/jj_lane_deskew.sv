// ============================================================================
// jj_lane_deskew.sv : Training word decode and lane deskew
// ============================================================================

module jj_lane_deskew
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic             clk,
    input logic             rst,
    input logic [LANES-1:0] lane_clk,
    input logic [LANES-1:0] line_clk,

    input logic              in_valid,
    input word_t [LANES-1:0] in_word,
    input logic  [LANES-1:0] in_live,
    input logic  [LANES-1:0] aligned,

    output logic              out_valid,
    output word_t [LANES-1:0] out_word,
    output logic  [LANES-1:0] out_ts,
    output logic  [LANES-1:0] out_reseed,
    output logic  [LANES-1:0] out_ready,

    output logic                              ts_valid,
    output logic        [          LANES-1:0] ts_lanes,
    output logic        [WIDTH_CODE_BITS-1:0] ts_width,
    output depth_code_e                       ts_depth,
    output logic                              ts_live,
    output logic                              ts_aligned,
    output logic        [          LANES-1:0] skew_fault
);

  localparam int unsigned LINE_SLOT_BITS = $clog2(SKEW_MAX);
  localparam int unsigned DELAY_BITS = WCOUNT_BITS + 1;
  localparam int unsigned ENTRY_BITS = WORD_BITS + 3;
  localparam int unsigned LANE_BITS = LANES > 1 ? $clog2(LANES) : 1;

  typedef logic signed [DELAY_BITS-1:0] delay_t;

  // ==========================================================================
  // Training word decode
  // ==========================================================================

  ts_word_t [    LANES-1:0] fields;
  logic     [    LANES-1:0] is_ts;
  logic                     any_ts;
  logic     [LANE_BITS-1:0] first;

  always_comb begin
    first = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      fields[lane] = ts_word_t'(in_word[lane]);
      is_ts[lane] = aligned[lane] && in_live[lane] && ts_is_valid(in_word[lane]) &&
          fields[lane].lane == LANE_ID_BITS'(lane);
      if (is_ts[lane]) begin
        first = LANE_BITS'(lane);
      end
    end
  end

  assign any_ts = |is_ts;

  always_ff @(posedge clk) begin
    if (rst) begin
      ts_valid <= 1'b0;
      ts_lanes <= '0;
      ts_width <= '0;
      ts_depth <= DEPTH_64;
      ts_live    <= 1'b0;
      ts_aligned <= 1'b0;
    end else begin
      ts_valid <= in_valid && any_ts;
      ts_lanes <= in_valid ? is_ts : '0;
      if (in_valid && any_ts) begin
        ts_width <= fields[first].width;
        ts_depth <= fields[first].depth;
        ts_live    <= fields[first].live;
        ts_aligned <= fields[first].aligned;
      end
    end
  end

  // ==========================================================================
  // Lane delay
  // ==========================================================================
  // The output stands at reference count ref_count, and lane l reads the
  // word delay[l] words behind its newest. A training word with count c sets
  // delay c - ref_count. A lane later than every other lane gets a negative
  // delay, and the output then holds until it reaches zero, so data lanes
  // are delayed further and no word is lost.
  //
  // When every deskewed lane is delayed by at least one word, as after the
  // latest lane leaves in a narrowing, a cycle without a PHY word still
  // sends the next stored word and every delay drops by one. The delays
  // shrink to what the remaining lanes need without losing a word.

  logic   [WCOUNT_BITS-1:0] ref_count;
  logic   [      LANES-1:0] deskewed;
  delay_t [      LANES-1:0] delay;

  logic                     ref_valid;
  logic   [WCOUNT_BITS-1:0] ref_now;
  logic   [      LANES-1:0] waiting;
  logic   [      LANES-1:0] slack;
  logic                     hold;
  logic                     drain;
  logic                     emit;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      waiting[lane] = deskewed[lane] && delay[lane] < 0;
      slack[lane]   = !deskewed[lane] || delay[lane] > 0;
    end
  end

  assign ref_valid = |deskewed;
  assign ref_now   = ref_valid ? ref_count : fields[first].wcount;
  assign hold      = in_valid && |waiting;
  assign drain     = !in_valid && ref_valid && &slack;
  assign emit      = (in_valid && ref_valid && !hold) || drain;

  function automatic logic in_range(input delay_t value);
    return value >= -delay_t'(SKEW_MAX) && value <= delay_t'(SKEW_MAX);
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_count <= '0;
    end else if (emit) begin
      ref_count <= ref_count + 1'b1;
    end else if (in_valid && !ref_valid && any_ts) begin
      ref_count <= fields[first].wcount + 1'b1;
    end
  end

  // ==========================================================================
  // Delay lines
  // ==========================================================================
  // Eight stored words per lane, newest first. Delay 0 takes the incoming
  // word and delay d the stored word d - 1. The line shifts on its own gated
  // clock, which runs only for a valid word on a lane that is up, so the
  // line needs no write enables. The output register runs from the lane's
  // clock.

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [   WCOUNT_BITS-1:0]                 offset;
    delay_t                                           fresh;
    delay_t                                           held;
    delay_t                                           shrunk;
    logic        [      SKEW_MAX-1:0][ENTRY_BITS-1:0] line;
    logic        [    ENTRY_BITS-1:0]                 entry;
    logic        [    ENTRY_BITS-1:0]                 tap;
    logic        [LINE_SLOT_BITS-1:0]                 tap_slot;
    logic                                             seeded;
    logic                                             marker;
    logic                                             moved;

    // Delay from the training word count
    assign offset = $signed(fields[lane].wcount - ref_now);
    assign fresh  = delay_t'(offset) + delay_t'({1'b0, hold});
    assign held   = delay[lane] + delay_t'({1'b0, hold});
    assign shrunk = delay[lane] - 1'b1;

    always_ff @(posedge clk) begin
      if (rst) begin
        deskewed[lane]   <= 1'b0;
        delay[lane]      <= '0;
        skew_fault[lane] <= 1'b0;
      end else begin
        skew_fault[lane] <= 1'b0;
        if (!aligned[lane]) begin
          deskewed[lane] <= 1'b0;
          delay[lane]    <= '0;
        end else if (in_valid && is_ts[lane]) begin
          deskewed[lane]   <= in_range(fresh);
          delay[lane]      <= in_range(fresh) ? fresh : '0;
          skew_fault[lane] <= !in_range(fresh);
        end else if (in_valid && deskewed[lane]) begin
          deskewed[lane]   <= in_range(held);
          delay[lane]      <= in_range(held) ? held : '0;
          skew_fault[lane] <= !in_range(held);
        end else if (drain && deskewed[lane]) begin
          delay[lane] <= shrunk;
        end
      end
    end

    // Delay line and output register
    assign entry    = {in_live[lane], is_ts[lane], fields[lane].reseed, in_word[lane]};

    // The slot is an unsigned variable. A size cast of the signed delay stays
    // signed, and synthesis then reads slots 4 to 7 as negative indices.
    assign tap_slot = LINE_SLOT_BITS'(delay[lane] - 1);
    assign tap      = delay[lane] <= 0 ? entry : line[tap_slot];

    always_ff @(posedge line_clk[lane]) begin
      line <= {line[SKEW_MAX-2:0], entry};
    end

    logic [ENTRY_BITS-2:0] out_entry;
    logic                  out_live;
    logic                  live_now;

    always_ff @(posedge lane_clk[lane]) begin
      if (emit) begin
        out_entry <= tap[ENTRY_BITS-2:0];
      end
    end

    assign {out_ts[lane], out_reseed[lane], out_word[lane]} = out_entry;

    // A lane is ready once a reseed marker has passed at its final delay,
    // and only for a live word
    assign marker = emit && tap[ENTRY_BITS-2] && tap[ENTRY_BITS-3];
    assign moved = in_valid && is_ts[lane] && deskewed[lane] && fresh != held;

    assign live_now = emit ? tap[ENTRY_BITS-1] : out_live;

    always_ff @(posedge clk) begin
      if (rst) begin
        seeded          <= 1'b0;
        out_live        <= 1'b0;
        out_ready[lane] <= 1'b0;
      end else begin
        if (!deskewed[lane] || moved) begin
          seeded <= 1'b0;
        end else if (marker && !waiting[lane]) begin
          seeded <= 1'b1;
        end
        out_live <= live_now;
        out_ready[lane] <= aligned[lane] && deskewed[lane] && !waiting[lane] && (seeded || marker) &&
            live_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= emit;
    end
  end

endmodule
