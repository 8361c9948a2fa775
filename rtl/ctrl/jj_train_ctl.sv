// ============================================================================
// jj_train_ctl.sv : Training progress, far end fields and link health
// ============================================================================

module jj_train_ctl
  import jj_pkg::*;
#(
    parameter  int unsigned LANES       = 16,
    localparam int unsigned TIMER_BITS  = 20,
    localparam int unsigned THRESH_BITS = 8
) (
    input logic clk,
    input logic rst,

    // Configuration
    input logic [ TIMER_BITS-1:0] train_timeout,
    input logic [ TIMER_BITS-1:0] health_timeout,
    input logic [ TIMER_BITS-1:0] crc_window,
    input logic [THRESH_BITS-1:0] crc_threshold,

    // Link state
    input logic   enabled,
    input logic   own_live,
    input logic   waking,
    input logic   in_init,
    input logic   linked,
    input logic   health_run,
    input logic   training,
    input logic   start_training,
    input width_e rx_width_next,

    // Training sequences on the wire
    input logic sequence_start,
    input logic sequence_end,
    input logic lane_training,

    // Far end
    // Lane fields are plain inputs. A lane port of modport pm would make the
    // lane outputs ports of this module as well, which flattening ties off.
    input logic          [          LANES-1:0] rx_aligned,
    input logic                                rx_ts_valid,
    input logic          [WIDTH_CODE_BITS-1:0] rx_ts_width,
    input depth_code_e                         rx_ts_depth,
    input logic                                rx_ts_live,
    input logic                                rx_ts_aligned,
    input logic                                rx_switch,
          jj_peer_if.dst                       peer,
    input logic          [          LANES-1:0] rx_ts_lanes,
    input logic                                rx_ts_framed,
    input logic                                rx_flit,
    input logic                                crc_fail,

    // Progress and triggers
    jj_train_if.ctl train
);

  localparam int unsigned TRAIN_SEQUENCES = 64;
  localparam int unsigned WAKE_SEQUENCES = 8;
  localparam int unsigned COUNT_BITS = $clog2(TRAIN_SEQUENCES + 1);
  localparam int unsigned LANES_CODE = $clog2(LANES);
  localparam int unsigned HEALTH_MIN = 256;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic        [WIDTH_CODE_BITS-1:0] peer_width;
  depth_code_e                       peer_depth_q;
  logic                              peer_live;
  logic                              peer_ts;
  logic                              peer_aligned;
  logic                              peer_unaligned;
  logic                              aligned_mark;
  logic                              peer_framed;
  logic                              peer_flits;
  logic                              trained_live;
  logic        [     COUNT_BITS-1:0] sequences;
  logic        [     TIMER_BITS-1:0] train_timer;
  logic                              linked_q;
  logic        [     TIMER_BITS-1:0] health_timer;
  logic        [     TIMER_BITS-1:0] window_timer;
  logic        [    THRESH_BITS-1:0] crc_count;

  // ==========================================================================
  // Training words of the far end
  // ==========================================================================

  logic                              peer_width_ok;
  logic        [          LANES-1:0] peer_mask;
  logic                              ts_in_flits;
  logic                              own_aligned;
  logic                              train_ready;
  logic                              count_ready;
  logic                              peer_mark;
  logic                              mark_fall;
  logic                              peer_fresh;
  logic                              final_sequence;
  logic        [     COUNT_BITS-1:0] last_sequence;
  logic                              count_ready_q;
  logic                              sequence_whole;

  assign peer_width_ok = peer_width >= WIDTH_CODE_BITS'(WIDTH_X2) &&
      peer_width <= WIDTH_CODE_BITS'(LANES_CODE);
  assign peer_mask = LANES'(width_mask(width_clamp(peer_width, LANES), LANES));
  assign own_aligned = peer_ts && peer_width_ok && (peer_mask & ~rx_aligned) == '0;
  assign train_ready = own_aligned && peer_live == own_live;

  // A LIVE = 0 training word while this end holds live state
  // Such a word before the far first flit that follows a live training is a
  // new far training from fresh state. After a TRAIN it is only the tail of
  // the far TRAIN.
  assign ts_in_flits = peer_flits && (peer_mask & rx_ts_lanes) != '0;
  assign peer_fresh = (training ? own_live : trained_live) && rx_ts_valid && !rx_ts_live &&
      !peer_flits;

  // Far ALIGNED mark
  // Only lane 0 gives the mark. Returning lanes of a far widening carry
  // ALIGNED = 0 beside the far flits and would stop the count of an end
  // that still trains.
  assign peer_mark = rx_ts_valid && rx_ts_lanes[0];

  // A mark that falls while this end waits for the far first flit shows a
  // far receiver that lost its lanes after this end completed. Those lanes
  // realign only on training words, so the end trains again.
  assign mark_fall = linked && !peer_flits && peer_aligned && peer_mark && !rx_ts_aligned;

  assign count_ready = train_ready && peer_aligned;
  assign last_sequence = waking ? COUNT_BITS'(WAKE_SEQUENCES - 1) : COUNT_BITS'(TRAIN_SEQUENCES - 1);
  assign final_sequence = training && count_ready && sequence_whole && sequences >= last_sequence;

  // ==========================================================================
  // Training progress
  // ==========================================================================

  // The far end's first flit is the first one framed after a training word
  // of this training. Its flits sent before that training are still in the
  // receive pipeline when the training words reach the decode ahead of it,
  // and counting one of them would turn the rest of the far training into a
  // retrain trigger.
  always_ff @(posedge clk) begin
    if (rst || start_training) begin
      peer_ts        <= 1'b0;
      peer_aligned   <= 1'b0;
      peer_unaligned <= 1'b0;
      aligned_mark   <= 1'b0;
      peer_framed    <= 1'b0;
      peer_flits     <= 1'b0;
      sequences      <= '0;
    end else begin
      peer_unaligned <= mark_fall;
      if (training && rx_ts_valid) begin
        peer_ts <= 1'b1;
      end
      if ((training || linked) && peer_mark) begin
        peer_aligned <= rx_ts_aligned;
      end
      aligned_mark <= training && own_aligned;
      if (peer_ts && rx_ts_framed) begin
        peer_framed <= 1'b1;
      end
      // Far training words after its first flit, while this end still
      // trains, are a new far training. The far end is then not yet in
      // flits, so this end must not take them as a trigger once it is done.
      if (training && ts_in_flits) begin
        peer_framed <= 1'b0;
        peer_flits  <= 1'b0;
      end else if (enabled && peer_framed && rx_flit) begin
        peer_flits <= 1'b1;
      end
      // An end that joins a retrain can see the far training before its own
      // first training word, so only sequences sent as training count
      if (!training || !count_ready) begin
        sequences <= '0;
      end else if (sequence_end && lane_training && sequence_whole &&
                   sequences != COUNT_BITS'(TRAIN_SEQUENCES)) begin
        sequences <= sequences + 1'b1;
      end
    end
  end

  // LIVE of the last training sent
  always_ff @(posedge clk) begin
    if (rst || !enabled) begin
      trained_live <= 1'b0;
    end else if (training) begin
      trained_live <= own_live;
    end
  end

  // Whole sequences
  // A sequence counts only when the conditions already held in the cycle
  // before its first word, which is the cycle whose ALIGNED mark that word
  // carries. A sequence already under way when they come true is not one
  // of the N.
  always_ff @(posedge clk) begin
    if (rst) begin
      count_ready_q <= 1'b0;
    end else begin
      count_ready_q <= training && count_ready && !start_training;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || start_training || !training || !count_ready) begin
      sequence_whole <= 1'b0;
    end else if (sequence_start) begin
      sequence_whole <= count_ready_q;
    end
  end

  // Far end fields, frozen by its first flit and then moved by width switches
  // A switch flit can arrive in this end's own retrain, ahead of the far
  // training words, when the far end held its retrain for the countdown.
  always_ff @(posedge clk) begin
    if (rst) begin
      peer_width   <= '0;
      peer_depth_q <= DEPTH_64;
      peer_live    <= 1'b0;
    end else if (rx_ts_valid && !peer_flits && enabled) begin
      peer_width   <= rx_ts_width;
      peer_depth_q <= rx_ts_depth;
      peer_live    <= rx_ts_live;
    end else if (rx_switch) begin
      peer_width <= WIDTH_CODE_BITS'(rx_width_next);
    end
  end

  // ==========================================================================
  // Training, health and CRC limits
  // ==========================================================================

  // Each limit is compared with the value that its timer or count takes in
  // the next cycle, and the result is registered. The limit ports then reach
  // the retrain triggers only through a flop, and a new limit acts one cycle
  // after it is written. The CRC compare takes the count with the failure of
  // this cycle, ahead of the clear at the end of a window, so a failure in
  // the last cycle of a window counts as well. A health limit below
  // HEALTH_MIN acts as HEALTH_MIN.

  logic                   first_wait;
  logic                   train_timing;
  logic                   wait_hit;
  logic [ TIMER_BITS-1:0] train_timer_next;
  logic [ TIMER_BITS-1:0] health_timer_next;
  logic                   health_reached;
  logic                   window_end;
  logic [THRESH_BITS-1:0] crc_total;
  logic [THRESH_BITS-1:0] crc_count_next;
  logic                   train_over;
  logic                   health_over;
  logic                   crc_over;
  logic                   train_timeout_hit;
  logic                   health_hit;
  logic                   crc_hit;

  // Wait for the far first flit
  // The training timer restarts in the first cycle after a training and then
  // bounds the wait, because a far end that never aligned sends no first
  // flit. The health timer is held until that flit, because the far end can
  // train for about 56 sequences more than an end that it woke.
  assign first_wait = linked && linked_q && !peer_flits;
  assign train_timing = training || first_wait;

  assign train_timer_next = rst || start_training || !train_timing ? '0 :
      train_timer + TIMER_BITS'(train_timer != '1);
  assign health_timer_next = rst || !health_run || !peer_flits || peer.valid ? '0 :
      health_timer + TIMER_BITS'(health_timer != '1);
  assign health_reached = health_timer_next >= health_timeout &&
      health_timer_next >= TIMER_BITS'(HEALTH_MIN);
  assign window_end = window_timer + 1'b1 >= crc_window;
  assign crc_total = crc_count + THRESH_BITS'(crc_fail && crc_count != '1);
  assign crc_count_next = rst || !linked || window_end ? '0 : crc_total;

  always_ff @(posedge clk) begin
    if (rst) begin
      linked_q <= 1'b0;
    end else begin
      linked_q <= linked;
    end
  end

  always_ff @(posedge clk) begin
    train_timer  <= train_timer_next;
    health_timer <= health_timer_next;
    window_timer <= rst || !linked || window_end ? '0 : window_timer + 1'b1;
    crc_count    <= crc_count_next;
    train_over   <= train_timeout != '0 && train_timer_next >= train_timeout;
    health_over  <= health_timeout != '0 && health_reached;
    crc_over     <= !rst && linked && crc_threshold != '0 && crc_total >= crc_threshold;
  end

  // A wait that ends outside INIT retrains, because the state is live
  assign wait_hit                = first_wait && !in_init && train_over;

  assign train_timeout_hit       = train_timing && train_over;
  assign health_hit              = (health_run && health_over) || wait_hit;
  assign crc_hit                 = linked && crc_over;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign train.peer_framed       = peer_framed;
  assign train.peer_flits        = peer_flits;
  assign train.peer_width        = peer_width;
  assign train.peer_depth        = peer_depth_q;
  assign train.peer_mask         = peer_mask;
  assign train.ts_in_flits       = ts_in_flits;
  assign train.aligned_mark      = aligned_mark;
  assign train.peer_fresh        = peer_fresh;
  assign train.peer_unaligned    = peer_unaligned;
  assign train.final_sequence    = final_sequence;
  assign train.train_timeout_hit = train_timeout_hit;
  assign train.health_hit        = health_hit;
  assign train.crc_hit           = crc_hit;

endmodule
