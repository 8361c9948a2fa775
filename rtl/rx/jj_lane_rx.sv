// ============================================================================
// jj_lane_rx.sv : Lane receive, descrambling and destriping
// ============================================================================

module jj_lane_rx
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic clk,
    input logic rst,

    input logic [LANES*WORD_BITS-1:0] phy_rx_data,
    input logic                       phy_rx_valid,
    input logic [          LANES-1:0] phy_rx_lane_up,

    jj_rx_flit_if.src rx,
    jj_lane_ctl_if.rx ctl,

    output logic [LANES-1:0] ts_lanes,
    output logic [LANES-1:0] lane_fault,
    output logic             flit_drop
);

  localparam int unsigned INDEX_BITS = 3;
  localparam int unsigned CHUNKS = FLIT_BITS / WORD_BITS;

  typedef logic [INDEX_BITS-1:0] index_t;

  // ==========================================================================
  // Alignment, one lane each
  // ==========================================================================

  logic              window_valid;
  logic              rotated_valid;
  word_t [LANES-1:0] rotated;
  logic  [LANES-1:0] aligned;
  logic  [LANES-1:0] align_fault;
  logic  [LANES-1:0] skew_fault;

  always_ff @(posedge clk) begin
    if (rst) begin
      window_valid  <= 1'b0;
      rotated_valid <= 1'b0;
    end else begin
      window_valid  <= phy_rx_valid;
      rotated_valid <= window_valid;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_align
    jj_lane_align #(
        .LANE(lane)
    ) u_align (
        .clk         (clk),
        .rst         (rst),
        .lane_up     (phy_rx_lane_up[lane]),
        .in_valid    (phy_rx_valid),
        .in_word     (phy_rx_data[lane*WORD_BITS+:WORD_BITS]),
        .window_valid(window_valid),
        .out_word    (rotated[lane]),
        .aligned     (aligned[lane]),
        .lane_fault  (align_fault[lane])
    );
  end

  // ==========================================================================
  // Deskew
  // ==========================================================================

  logic              desk_valid;
  word_t [LANES-1:0] desk_word;
  logic  [LANES-1:0] desk_ts;
  logic  [LANES-1:0] desk_reseed;
  logic  [LANES-1:0] desk_ready;

  jj_lane_deskew #(
      .LANES(LANES)
  ) u_deskew (
      .clk       (clk),
      .rst       (rst),
      .in_valid  (rotated_valid),
      .in_word   (rotated),
      .aligned   (aligned),
      .out_valid (desk_valid),
      .out_word  (desk_word),
      .out_ts    (desk_ts),
      .out_reseed(desk_reseed),
      .out_ready (desk_ready),
      .ts_valid  (ctl.rx_ts_valid),
      .ts_lanes  (ts_lanes),
      .ts_width  (ctl.rx_ts_width),
      .ts_depth  (ctl.rx_ts_depth),
      .ts_live   (ctl.rx_ts_live),
      .skew_fault(skew_fault)
  );

  assign lane_fault = align_fault | skew_fault;

  if (LANES < MAX_LANES) begin : g_aligned_pad
    assign ctl.rx_aligned = {{(MAX_LANES - LANES) {1'b0}}, desk_ready};
  end else begin : g_aligned
    assign ctl.rx_aligned = desk_ready;
  end

  // ==========================================================================
  // Descrambler
  // ==========================================================================
  // Every word that is not a training word advances the lane descrambler,
  // matching the transmitter, and a marked training word reseeds it.

  scr_t  [LANES-1:0] scrambler;
  word_t [LANES-1:0] plain;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_descramble
    assign plain[lane] = desk_word[lane] ^ scr_bits(scrambler[lane]);

    always_ff @(posedge clk) begin
      if (rst) begin
        scrambler[lane] <= scr_seed(LANE_ID_BITS'(lane));
      end else if (desk_valid) begin
        if (!desk_ts[lane]) begin
          scrambler[lane] <= scr_next(scrambler[lane]);
        end else if (desk_reseed[lane]) begin
          scrambler[lane] <= scr_seed(LANE_ID_BITS'(lane));
        end
      end
    end
  end

  // ==========================================================================
  // Flit framing
  // ==========================================================================
  // A training word on lane 0 restarts framing and takes the width, so the
  // first word after training is word 0 of a flit. Framing stops while lane 0
  // is not ready. A flit with a training word, or with a word from another
  // lane that is not ready, is dropped.

  logic               framed;
  index_t             index;
  width_e             width_q;
  logic               broken;
  logic   [LANES-1:0] data_lanes;
  logic               word_bad;
  logic               last_word;
  logic               flit_valid;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      data_lanes[lane] = (1 << width_q) > lane;
    end
  end

  assign word_bad  = |(data_lanes & (desk_ts | ~desk_ready));
  assign last_word = index == INDEX_BITS'((CHUNKS >> width_q) - 1);

  always_ff @(posedge clk) begin
    if (rst) begin
      framed     <= 1'b0;
      index      <= '0;
      width_q    <= WIDTH_X2;
      broken     <= 1'b0;
      flit_valid <= 1'b0;
      flit_drop  <= 1'b0;
    end else begin
      flit_valid <= 1'b0;
      flit_drop  <= 1'b0;
      if (desk_valid) begin
        if (!desk_ready[0]) begin
          framed <= 1'b0;
          index  <= '0;
          broken <= 1'b0;
        end else if (desk_ts[0]) begin
          framed  <= 1'b1;
          index   <= '0;
          width_q <= ctl.rx_width;
          broken  <= 1'b0;
        end else if (framed) begin
          if (last_word) begin
            index      <= '0;
            broken     <= 1'b0;
            flit_valid <= !(broken || word_bad);
            flit_drop  <= broken || word_bad;
          end else begin
            index  <= index + 1'b1;
            broken <= broken || word_bad;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Destriping
  // ==========================================================================
  // Chunk k comes from lane k mod W in word k div W.

  flit_t flit;

  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    word_t [WIDTH_X16:WIDTH_X2] source;
    logic  [WIDTH_X16:WIDTH_X2] load;

    for (genvar code = int'(WIDTH_X2); code <= int'(WIDTH_X16); code++) begin : g_width
      if ((1 << code) <= LANES) begin : g_used
        assign source[code] = plain[chunk%(1<<code)];
        assign load[code]   = width_q == width_e'(code) && 32'(index) == (chunk >> code);
      end else begin : g_unused
        assign source[code] = '0;
        assign load[code]   = 1'b0;
      end
    end

    word_t picked;

    always_comb begin
      picked = '0;
      for (int code = int'(WIDTH_X2); code <= int'(WIDTH_X16); code++) begin
        if (load[code]) begin
          picked = source[code];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (desk_valid && framed && !desk_ts[0] && |load) begin
        flit[chunk*WORD_BITS+:WORD_BITS] <= picked;
      end
    end
  end

  // Width switch not started yet
  assign ctl.rx_switch           = 1'b0;
  assign ctl.rx_switch_seq_valid = 1'b0;
  assign ctl.rx_switch_seq       = '0;

  logic unused_switch;
  assign unused_switch = ^{ctl.rx_width_next, ctl.rx_switch_arm};

  assign rx.valid = flit_valid;
  assign rx.flit = flit;

endmodule
