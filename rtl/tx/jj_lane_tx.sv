// ============================================================================
// jj_lane_tx.sv : Lane FIFO, late stamp, striping and scrambling
// ============================================================================

module jj_lane_tx
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic clk,
    input logic rst,
    input logic scan_en,

    // Link state from the power manager
    input logic link_down,

    jj_enc_flit_if.dst enc,
    jj_stamp_if.lane   stamp,
    jj_lane_ctl_if.tx  ctl,

    output logic [LANES*WORD_BITS-1:0] phy_tx_data,
    input  logic                       phy_tx_strobe,
    input  logic [          LANES-1:0] phy_tx_lane_en,

    output logic flit_sent,
    output logic replay_sent,
    output logic null_sent
);

  localparam int unsigned FIFO_DEPTH = lane_fifo_depth(LANES);
  localparam int unsigned COUNT_BITS = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned ENTRY_BITS = FLIT_BITS + 1;
  localparam int unsigned INDEX_BITS = 3;
  localparam int unsigned PHASE_BITS = $clog2(TS_SEQ_WORDS);
  localparam int unsigned CHUNKS = FLIT_BITS / WORD_BITS;
  localparam int unsigned CHUNK_BITS = $clog2(CHUNKS);

  typedef logic [INDEX_BITS-1:0] index_t;

  // ==========================================================================
  // Lane count and flit length of a width code
  // ==========================================================================

  function automatic logic [LANE_ID_BITS:0] width_lanes(input width_e code);
    return (LANE_ID_BITS + 1)'(1) << code;
  endfunction

  function automatic index_t last_index(input width_e code);
    return INDEX_BITS'((CHUNKS >> code) - 1);
  endfunction

  function automatic logic [LANES-1:0] lane_mask(input width_e code);
    logic [LANES-1:0] mask;
    for (int lane = 0; lane < LANES; lane++) begin
      mask[lane] = (LANE_ID_BITS + 1)'(lane) < width_lanes(code);
    end
    return mask;
  endfunction

  // ==========================================================================
  // Word timing
  // ==========================================================================
  // A lane enters or leaves training, and flits start or stop, only where a
  // training sequence would begin and no flit is part sent. The switch flit
  // always starts at such a boundary, where the returning lanes leave
  // training and the new width takes effect.
  //
  // At a link-down the flit in progress ends and no other flit starts, so
  // the lanes send their mask alone up to the boundary where training
  // begins. A flit taken later would carry the reset state of the scheduler.
  // The boundary after that flit takes the width of the power manager.

  logic   [WCOUNT_BITS-1:0] wcount;
  index_t                   index;
  logic   [      LANES-1:0] train_q;
  logic                     flits_q;
  width_e                   width_q;

  logic   [      LANES-1:0] lane_live;
  logic                     boundary;
  logic                     switching;
  logic   [      LANES-1:0] returning;
  logic   [      LANES-1:0] train;
  logic                     flits;
  width_e                   width;
  logic                     reseed;
  logic                     slot;

  assign boundary = wcount[PHASE_BITS-1:0] == '0 && index == '0;
  assign train    = lane_live & (boundary ? ctl.tx_train[LANES-1:0] & ~returning : train_q);
  assign flits    = (boundary ? ctl.tx_flits : flits_q) && !(link_down && index == '0);
  assign reseed   = wcount[PHASE_BITS-1:0] == PHASE_BITS'(TS_SEQ_WORDS - 1);
  assign slot     = !rst && phy_tx_strobe && flits && index == '0;

  always_comb begin
    if (switching) begin
      width = ctl.tx_width_next;
    end else if (boundary && !flits_q) begin
      width = ctl.tx_width;
    end else begin
      width = width_q;
    end
  end

  // Switch flit starting at this boundary
  assign switching = boundary && flits && stamp.switch_flit && ctl.tx_switch_arm;
  assign returning = switching ? lane_mask(ctl.tx_width_next) : '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      wcount  <= '0;
      index   <= '0;
      train_q <= '0;
      flits_q <= 1'b0;
      width_q <= WIDTH_X2;
    end else if (phy_tx_strobe) begin
      wcount  <= wcount + 1'b1;
      train_q <= train;
      flits_q <= flits && !(link_down && index == last_index(width));
      width_q <= width;
      if (!flits || index == last_index(width)) begin
        index <= '0;
      end else begin
        index <= index + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Flit FIFO
  // ==========================================================================
  // While link_down is high the FIFO is emptied without pops, because the
  // builder restores all its credits itself.

  logic  [COUNT_BITS-1:0] count;
  logic                   head_valid;
  logic                   head_replay;
  flit_t                  head_flit;
  logic                   take;

  jj_lane_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(ENTRY_BITS)
  ) u_fifo (
      .clk       (clk),
      .rst       (rst),
      .scan_en   (scan_en),
      .flush     (link_down),
      .in_valid  (enc.valid),
      .in_data   ({enc.replay, enc.flit}),
      .head_valid(head_valid),
      .head_data ({head_replay, head_flit}),
      .take      (take),
      .count     (count)
  );

  assign take    = slot && head_valid;
  assign enc.pop = take;

  // ==========================================================================
  // Late stamp
  // ==========================================================================
  // Both templates carry ACK and MSG at zero, so the stamp is a plain write
  // of bits 20:0 and an XOR of their CRC and parity columns.

  seq_t                 null_seq;
  flit_t                template_flit;
  flit_t                stamped;
  flit_t                stamped_q;
  logic  [HDR_BITS-1:0] stamp_bits;
  hdr_t                 null_hdr;
  logic                 head_data;
  seq_t                 head_seq;

  assign null_hdr   = '{data: 1'b0, seq: null_seq, ack: '0, msg: MSG_NOP};
  assign stamp_bits = HDR_BITS'({stamp.ack, stamp.msg});
  assign head_data  = head_flit[HDR_DATA_BIT];
  assign head_seq   = head_flit[HDR_SEQ_LSB+:SEQ_BITS];

  always_comb begin
    template_flit = head_valid ? head_flit : null_flit(null_hdr);
    stamped = template_flit;
    stamped[HDR_LSB+:STAMP_BITS] = stamp_bits[STAMP_BITS-1:0];
    stamped[CRC_LSB+:CRC_BITS] = template_flit[CRC_LSB+:CRC_BITS] ^ hdr_crc_delta(stamp_bits);
    stamped[PAR_LSB+:PAR_BITS] = template_flit[PAR_LSB+:PAR_BITS] ^ hdr_par_delta(stamp_bits);
  end

  assign stamp.take = slot;
  assign stamp.data = head_valid;

  // The flit taken now starts a training sequence, and so does every 32nd
  // flit after it at any width
  assign stamp.aligned = slot && boundary;

  // Later words of a flit at x8 and below
  always_ff @(posedge clk) begin
    if (slot && width != WIDTH_X16) begin
      stamped_q <= stamped;
    end
  end

  // Lowest sequence not yet sent, for null headers, 0 from link-down until
  // the first new data flit
  always_ff @(posedge clk) begin
    if (rst || link_down) begin
      null_seq <= '0;
    end else if (take && !head_replay && head_data) begin
      null_seq <= head_seq + 1'b1;
    end
  end

  // ==========================================================================
  // Width switch
  // ==========================================================================

  logic switch_take;
  logic switch_done;
  seq_t switch_seq;

  assign switch_take = slot && switching;

  always_ff @(posedge clk) begin
    if (rst) begin
      switch_done <= 1'b0;
      switch_seq  <= '0;
    end else begin
      switch_done <= switch_take;
      if (switch_take) begin
        switch_seq <= template_flit[HDR_SEQ_LSB+:SEQ_BITS];
      end
    end
  end

  assign ctl.tx_switch     = switch_done;
  assign ctl.tx_switch_seq = switch_seq;

  // ==========================================================================
  // Lane clocks
  // ==========================================================================
  // Each lane's scrambler and output word run from a gated clock that
  // follows the lane enable one cycle late. The extra edge after a disable
  // clears the output word, so a lane enabled again never repeats a stale
  // training word. Its first one or two words are zero, and it trains only
  // from the first boundary at which its clock runs.

  logic [LANES-1:0] clock_on;
  logic [LANES-1:0] lane_clk;

  // Every lane clock runs in reset, so the lane registers take their reset
  always_ff @(posedge clk) begin
    if (rst) begin
      clock_on <= '1;
    end else begin
      clock_on <= phy_tx_lane_en;
    end
  end

  assign lane_live = clock_on & phy_tx_lane_en;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_clock
    jj_clock_gate u_clock_gate (
        .clk      (clk),
        .en       (clock_on[lane]),
        .test_en  (scan_en),
        .clk_gated(lane_clk[lane])
    );
  end

  // ==========================================================================
  // Striping, training words and scrambling
  // ==========================================================================
  // Every word that is not a training word advances the lane scrambler, idle
  // words included, so a lane joins the flit stream in step with the peer.
  // Word 0 of lane l is always chunk l, so the fresh stamp only passes a
  // two-way select and the wide chunk select works from the held copy.

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic  [CHUNK_BITS-1:0] chunk;
    word_t                  flit_word;
    word_t                  lane_word;
    word_t                  word_q;
    scr_t                   scrambler;

    assign chunk = CHUNK_BITS'((32'(index) << width) | 32'(lane));
    assign flit_word = index == '0 ? stamped[lane*WORD_BITS+:WORD_BITS] :
        stamped_q[32'(chunk)*WORD_BITS+:WORD_BITS];

    always_comb begin
      if (train[lane]) begin
        lane_word = ts_build(LANE_ID_BITS'(lane), wcount, width, ctl.tx_depth, reseed, ctl.tx_live,
                             ctl.tx_aligned);
      end else if (flits && (LANE_ID_BITS + 1)'(lane) < width_lanes(width)) begin
        lane_word = flit_word ^ scr_bits(scrambler);
      end else begin
        lane_word = scr_bits(scrambler);
      end
    end

    always_ff @(posedge lane_clk[lane]) begin
      if (rst) begin
        scrambler <= scr_seed(LANE_ID_BITS'(lane));
      end else if (phy_tx_strobe) begin
        if (!train[lane]) begin
          scrambler <= scr_next(scrambler);
        end else if (reseed) begin
          scrambler <= scr_seed(LANE_ID_BITS'(lane));
        end
      end
    end

    always_ff @(posedge lane_clk[lane]) begin
      if (rst || !phy_tx_lane_en[lane]) begin
        word_q <= '0;
      end else if (phy_tx_strobe) begin
        word_q <= lane_word;
      end
    end

    assign phy_tx_data[lane*WORD_BITS+:WORD_BITS] = word_q;
  end

  // ==========================================================================
  // Trained lanes
  // ==========================================================================
  // A lane trains only from a boundary at which its clock runs, so a RESEED
  // word sent as training closes a whole sequence. The mark rises as that
  // word reaches phy_tx_data and clears with the enable or the request.

  logic [LANES-1:0] trained;

  always_ff @(posedge clk) begin
    if (rst) begin
      trained <= '0;
    end else begin
      trained <= phy_tx_lane_en & ctl.tx_train[LANES-1:0] &
          (trained | (train & {LANES{phy_tx_strobe && reseed}}));
    end
  end

  assign ctl.tx_trained = MAX_LANES'(trained);

  // Training requests of lanes above LANES have no lane to act on
  if (LANES < MAX_LANES) begin : g_unused_train
    logic unused_train;
    assign unused_train = ^ctl.tx_train[MAX_LANES-1:LANES];
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst) begin
      flit_sent   <= 1'b0;
      replay_sent <= 1'b0;
      null_sent   <= 1'b0;
    end else begin
      flit_sent   <= take;
      replay_sent <= take && head_replay;
      null_sent   <= slot && !head_valid;
    end
  end

endmodule
