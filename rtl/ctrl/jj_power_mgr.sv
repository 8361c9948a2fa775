// ============================================================================
// jj_power_mgr.sv : Link state machine, training and lane enables
// ============================================================================

module jj_power_mgr
  import jj_pkg::*;
#(
    parameter  int unsigned LANES       = 16,
    parameter  int unsigned DEPTH       = 256,
    localparam int unsigned RETRY_BITS  = 16,
    localparam int unsigned TIMER_BITS  = 20,
    localparam int unsigned THRESH_BITS = 8,
    localparam int unsigned STATE_BITS  = 3
) (
    input logic clk,
    input logic rst,

    // Configuration
    input logic                       link_en,
    input logic [WIDTH_CODE_BITS-1:0] sw_width,
    input logic                       retrain_req,
    input logic [     RETRY_BITS-1:0] retry_timeout,
    input logic [     TIMER_BITS-1:0] train_timeout,
    input logic [     TIMER_BITS-1:0] health_timeout,
    input logic [     TIMER_BITS-1:0] crc_window,
    input logic [    THRESH_BITS-1:0] crc_threshold,

    // PHY
    input  logic             phy_tx_strobe,
    input  logic [LANES-1:0] phy_rx_lane_up,
    output logic [LANES-1:0] phy_tx_lane_en,
    output logic [LANES-1:0] phy_rx_lane_en,
    output logic             phy_wake_req,

    // Lanes
          jj_lane_ctl_if.pm             lane,
    input logic             [LANES-1:0] rx_ts_lanes,
    input logic                         rx_flit,

    // Peer headers, CONTROL requests and credit init
          jj_peer_if.dst   peer,
          jj_ctl_msg_if.pm ctl,
    input logic            peer_heard,

    // Receive errors
    input logic crc_fail,
    input logic rx_framing,

    // Link state for the units
    output logic        link_down,
    output logic        link_active,
    output logic        retrain_done,
    output logic        sched_hold,
    output logic        credit_burst,
    output depth_code_e peer_depth,
    output logic        hold_new,
    output logic        datapath_sleep,

    // Status
    output logic [     STATE_BITS-1:0] link_state,
    output logic [WIDTH_CODE_BITS-1:0] tx_width_status,
    output logic [WIDTH_CODE_BITS-1:0] rx_width_status,

    // Interrupt and counter events
    output logic link_up_event,
    output logic link_down_event,
    output logic train_timeout_event,
    output logic retrain_event
);

  localparam int unsigned PHASE_BITS = $clog2(TS_SEQ_WORDS);
  localparam int unsigned TRAIN_SEQUENCES = 64;
  localparam int unsigned COUNT_BITS = $clog2(TRAIN_SEQUENCES + 1);
  localparam int unsigned LANES_CODE = $clog2(LANES);

  typedef enum logic [STATE_BITS-1:0] {
    STATE_DISABLED   = 3'd0,
    STATE_TRAIN      = 3'd1,
    STATE_INIT       = 3'd2,
    STATE_ACTIVE     = 3'd3,
    STATE_IDLE_ENTRY = 3'd4,
    STATE_SLEEP      = 3'd5,
    STATE_WAKE       = 3'd6,
    STATE_RETRAIN    = 3'd7
  } state_e;

  // ==========================================================================
  // Width helpers
  // ==========================================================================

  function automatic width_e width_clamp(input logic [WIDTH_CODE_BITS-1:0] code);
    if (code < WIDTH_CODE_BITS'(WIDTH_X2)) begin
      return WIDTH_X2;
    end else if (code > WIDTH_CODE_BITS'(LANES_CODE)) begin
      return width_e'(LANES_CODE);
    end
    return width_e'(code);
  endfunction

  function automatic logic [LANES-1:0] width_mask(input width_e width);
    logic [LANES-1:0] mask;
    for (int index = 0; index < LANES; index++) begin
      mask[index] = index < (1 << width);
    end
    return mask;
  endfunction

  function automatic depth_code_e own_depth();
    if (DEPTH >= 256) begin
      return DEPTH_256;
    end else if (DEPTH >= 128) begin
      return DEPTH_128;
    end
    return DEPTH_64;
  endfunction

  // ==========================================================================
  // State registers
  // ==========================================================================

  state_e                            state;
  logic                              training;
  logic                              retrain_send;
  logic                              retrain_from_init;
  width_e                            tx_width;
  logic        [WIDTH_CODE_BITS-1:0] peer_width;
  depth_code_e                       peer_depth_q;
  logic                              peer_live;
  logic                              peer_ts;
  logic                              peer_flits;
  logic        [     PHASE_BITS-1:0] phase;
  logic                              lane_flits;
  logic        [     COUNT_BITS-1:0] sequences;
  logic        [     TIMER_BITS-1:0] train_timer;
  logic        [     TIMER_BITS-1:0] health_timer;
  logic        [     TIMER_BITS-1:0] window_timer;
  logic        [    THRESH_BITS-1:0] crc_count;
  logic        [     RETRY_BITS-1:0] repeat_timer;
  logic                              init_done_seen;
  logic                              rx_known;
  logic                              answer_pending;

  // ==========================================================================
  // Wire-word phase and lane flit mirror
  // ==========================================================================
  // Lane transmit starts and stops flits where the wire-word count is a
  // multiple of TS_SEQ_WORDS. Its count runs from the same reset on the same
  // strobe, so a local copy of the low bits tells when flits really stop.

  logic                              sequence_end;
  logic                              flits_request;

  assign sequence_end  = phy_tx_strobe && phase == PHASE_BITS'(TS_SEQ_WORDS - 1);
  assign flits_request = !training && state != STATE_DISABLED && state != STATE_SLEEP;

  always_ff @(posedge clk) begin
    if (rst) begin
      phase      <= '0;
      lane_flits <= 1'b0;
    end else if (phy_tx_strobe) begin
      phase <= phase + 1'b1;
      if (phase == '0) begin
        lane_flits <= flits_request;
      end
    end
  end

  // ==========================================================================
  // Training words of the far end
  // ==========================================================================

  logic             peer_width_ok;
  logic [LANES-1:0] peer_mask;
  logic             own_live;
  logic             train_ready;
  logic             peer_fresh;
  logic             final_sequence;

  assign own_live = state != STATE_TRAIN;
  assign peer_width_ok = peer_width >= WIDTH_CODE_BITS'(WIDTH_X2) &&
      peer_width <= WIDTH_CODE_BITS'(LANES_CODE);
  assign peer_mask = width_mask(width_clamp(peer_width));
  assign train_ready   = peer_ts && peer_width_ok && peer_live == own_live &&
      (peer_mask & ~lane.rx_aligned[LANES-1:0]) == '0;

  // A LIVE training word of fresh state while this end holds live state
  assign peer_fresh = training && own_live && lane.rx_ts_valid && !lane.rx_ts_live && !peer_flits;

  assign final_sequence = training && train_ready && sequences >= COUNT_BITS'(TRAIN_SEQUENCES - 1);

  // ==========================================================================
  // Triggers
  // ==========================================================================

  logic running;
  logic ctl_peer;
  logic init_done_rx;
  logic retrain_rx;
  logic train_timeout_hit;
  logic health_hit;
  logic crc_hit;
  logic lane_lost;
  logic ts_in_flits;
  logic own_retrain;
  logic peer_retrain;
  logic peer_joined;
  logic train_done;

  assign running           = state == STATE_INIT || state == STATE_ACTIVE;
  assign ctl_peer          = peer.valid && msg_is_control(peer.hdr.msg);
  assign init_done_rx      = ctl_peer && msg_ctl_type(peer.hdr.msg) == CTL_INIT_DONE;
  assign retrain_rx        = ctl_peer && msg_ctl_type(peer.hdr.msg) == CTL_RETRAIN;

  assign train_timeout_hit = training && train_timeout != '0 && train_timer >= train_timeout;
  assign health_hit        = running && health_timeout != '0 && health_timer >= health_timeout;
  assign crc_hit           = running && crc_threshold != '0 && crc_count >= crc_threshold;
  assign lane_lost         = running && peer_flits && (peer_mask & ~phy_rx_lane_up) != '0;
  assign ts_in_flits       = peer_flits && (peer_mask & rx_ts_lanes) != '0;

  assign own_retrain       = running && (retrain_req || health_hit || crc_hit || lane_lost);
  assign peer_retrain      = running && (retrain_rx || ts_in_flits);
  assign peer_joined       = state == STATE_RETRAIN && !training && (retrain_rx || ts_in_flits);
  assign train_done        = final_sequence && sequence_end;

  // ==========================================================================
  // CONTROL requests
  // ==========================================================================
  // One request register. The scheduler is held in reset while the lanes
  // carry no flits, and the register is cleared only then, so a request is
  // never withdrawn while the scheduler can stamp it.

  logic                         req_valid;
  ctl_type_e                    req_type;
  logic      [CTL_ARG_BITS-1:0] req_arg;
  logic                         req_done;
  logic                         load_retrain;
  logic                         load_answer;
  logic                         load_init_done;

  assign sched_hold = !lane_flits && !flits_request && !final_sequence;
  assign req_done = req_valid && ctl.req_ready;

  assign load_retrain = !req_valid && state == STATE_RETRAIN && retrain_send && !training;
  assign load_answer = !req_valid && !load_retrain && state == STATE_ACTIVE && answer_pending;
  assign load_init_done = !req_valid && !load_retrain && !load_answer &&
      state == STATE_INIT && peer_heard && repeat_timer == '0;

  always_ff @(posedge clk) begin
    if (rst || sched_hold) begin
      req_valid <= 1'b0;
      req_type  <= CTL_NOP;
      req_arg   <= '0;
    end else if (req_done) begin
      req_valid <= 1'b0;
    end else if (load_retrain) begin
      req_valid <= 1'b1;
      req_type  <= CTL_RETRAIN;
      req_arg   <= '0;
    end else if (load_answer) begin
      req_valid <= 1'b1;
      req_type  <= CTL_INIT_DONE;
      req_arg   <= CTL_ARG_BITS'(1);
    end else if (load_init_done) begin
      req_valid <= 1'b1;
      req_type  <= CTL_INIT_DONE;
      req_arg   <= '0;
    end
  end

  assign ctl.req_valid = req_valid;
  assign ctl.req_type  = req_type;
  assign ctl.req_arg   = req_arg;

  // INIT_DONE repeat and answers
  always_ff @(posedge clk) begin
    if (rst || link_down) begin
      repeat_timer   <= '0;
      init_done_seen <= 1'b0;
      answer_pending <= 1'b0;
    end else begin
      if (req_done && req_type == CTL_INIT_DONE && req_arg == '0) begin
        repeat_timer <= retry_timeout;
      end else if (repeat_timer != '0) begin
        repeat_timer <= repeat_timer - 1'b1;
      end
      if (init_done_rx) begin
        init_done_seen <= 1'b1;
      end
      if (init_done_rx && msg_ctl_arg(peer.hdr.msg) == '0) begin
        answer_pending <= 1'b1;
      end else if (load_answer) begin
        answer_pending <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Link state machine
  // ==========================================================================
  // Idle entry, sleep, wake and width changes are not started yet. Their
  // states keep their codes, and the exits below already cover them.

  logic   start_training;
  logic   go_down;
  state_e state_next;

  always_comb begin
    state_next     = state;
    start_training = 1'b0;
    go_down        = 1'b0;

    if (!link_en) begin
      state_next = STATE_DISABLED;
      go_down    = state != STATE_DISABLED && state != STATE_TRAIN;
    end else begin
      case (state)
        STATE_DISABLED: begin
          state_next     = STATE_TRAIN;
          start_training = 1'b1;
        end
        STATE_TRAIN: begin
          if (train_timeout_hit) begin
            start_training = 1'b1;
          end else if (train_done) begin
            state_next = STATE_INIT;
          end
        end
        STATE_INIT, STATE_ACTIVE: begin
          if (rx_framing) begin
            go_down = 1'b1;
          end else if (own_retrain || peer_retrain) begin
            state_next     = STATE_RETRAIN;
            start_training = peer_retrain;
          end else if (state == STATE_INIT && peer_heard && init_done_seen) begin
            state_next = STATE_ACTIVE;
          end
        end
        STATE_IDLE_ENTRY: begin
          if (rx_framing) begin
            go_down = 1'b1;
          end
        end
        STATE_SLEEP: begin
          state_next = STATE_WAKE;
          start_training = 1'b1;
        end
        STATE_WAKE, STATE_RETRAIN: begin
          if (train_timeout_hit || peer_fresh) begin
            go_down = 1'b1;
          end else if (state == STATE_RETRAIN && !training &&
                       (peer_joined || (req_done && req_type == CTL_RETRAIN))) begin
            start_training = 1'b1;
          end else if (train_done) begin
            state_next = (state == STATE_RETRAIN && retrain_from_init) ? STATE_INIT : STATE_ACTIVE;
          end
        end
        default: state_next = STATE_DISABLED;
      endcase
      if (go_down) begin
        state_next     = STATE_TRAIN;
        start_training = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state             <= STATE_DISABLED;
      training          <= 1'b0;
      retrain_send      <= 1'b0;
      retrain_from_init <= 1'b0;
      tx_width          <= WIDTH_X2;
    end else begin
      state <= state_next;
      if (state_next == STATE_DISABLED) begin
        training <= 1'b0;
      end else if (start_training) begin
        training <= 1'b1;
      end else if (train_done) begin
        training <= 1'b0;
      end
      if (state_next == STATE_TRAIN && start_training) begin
        tx_width <= width_clamp(sw_width);
      end
      if (state != STATE_RETRAIN && state_next == STATE_RETRAIN) begin
        retrain_send      <= own_retrain && !peer_retrain;
        retrain_from_init <= state == STATE_INIT;
      end else if (start_training || state_next != STATE_RETRAIN) begin
        retrain_send <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Training progress
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst || start_training) begin
      peer_ts     <= 1'b0;
      peer_flits  <= 1'b0;
      sequences   <= '0;
      train_timer <= '0;
    end else begin
      if (training && lane.rx_ts_valid) begin
        peer_ts <= 1'b1;
      end
      if (state != STATE_DISABLED && peer_ts && rx_flit) begin
        peer_flits <= 1'b1;
      end
      if (!training || !train_ready) begin
        sequences <= '0;
      end else if (sequence_end && sequences != COUNT_BITS'(TRAIN_SEQUENCES)) begin
        sequences <= sequences + 1'b1;
      end
      if (!training) begin
        train_timer <= '0;
      end else if (train_timer != '1) begin
        train_timer <= train_timer + 1'b1;
      end
    end
  end

  // Far end fields, frozen by its first flit
  always_ff @(posedge clk) begin
    if (rst) begin
      peer_width   <= '0;
      peer_depth_q <= DEPTH_64;
      peer_live    <= 1'b0;
    end else if (lane.rx_ts_valid && !peer_flits && state != STATE_DISABLED) begin
      peer_width   <= lane.rx_ts_width;
      peer_depth_q <= lane.rx_ts_depth;
      peer_live    <= lane.rx_ts_live;
    end
  end

  // ==========================================================================
  // Link health and CRC failure window
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst || !running || peer.valid) begin
      health_timer <= '0;
    end else if (health_timer != '1) begin
      health_timer <= health_timer + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || !running) begin
      window_timer <= '0;
      crc_count    <= '0;
    end else if (window_timer + 1'b1 >= crc_window) begin
      window_timer <= '0;
      crc_count    <= '0;
    end else begin
      window_timer <= window_timer + 1'b1;
      if (crc_fail && crc_count != '1) begin
        crc_count <= crc_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Lane control
  // ==========================================================================

  logic [LANES-1:0] tx_mask;
  logic [LANES-1:0] tx_lanes_next;
  logic [LANES-1:0] rx_lanes_next;

  assign tx_mask = width_mask(tx_width);

  assign lane.tx_width = tx_width;
  assign lane.tx_train = MAX_LANES'(training ? tx_mask : '0);
  assign lane.tx_live = own_live;
  assign lane.tx_depth = own_depth();
  assign lane.tx_flits = flits_request;
  assign lane.rx_width = width_clamp(peer_width);

  // Width changes are not started yet
  assign lane.tx_width_next = tx_width;
  assign lane.tx_switch_arm = 1'b0;
  assign lane.rx_width_next = width_clamp(peer_width);
  assign lane.rx_switch_arm = 1'b0;

  logic unused_switch;
  assign unused_switch = ^{
    lane.tx_switch, lane.tx_switch_seq, lane.rx_switch, lane.rx_switch_seq_valid, lane.rx_switch_seq
  };

  assign tx_lanes_next = (state == STATE_DISABLED || state == STATE_SLEEP) ? '0 : tx_mask;

  always_comb begin
    if (state == STATE_DISABLED || state == STATE_SLEEP) begin
      rx_lanes_next = '0;
    end else if (!peer_flits) begin
      rx_lanes_next = '1;
    end else begin
      rx_lanes_next = peer_mask;
    end
  end

  // Transmit lanes change only after a strobe, on a word-slot boundary
  always_ff @(posedge clk) begin
    if (rst) begin
      phy_tx_lane_en <= '0;
      phy_rx_lane_en <= '0;
      phy_wake_req   <= 1'b0;
    end else begin
      if (phy_tx_strobe) begin
        phy_tx_lane_en <= tx_lanes_next;
      end
      phy_rx_lane_en <= rx_lanes_next;
      phy_wake_req   <= state_next == STATE_RETRAIN || state_next == STATE_WAKE;
    end
  end

  // ==========================================================================
  // Outputs to the units and status
  // ==========================================================================

  // Every class's CREDIT leads the first headers after any training
  assign credit_burst = train_done;

  assign link_down = state == STATE_DISABLED || state == STATE_TRAIN;
  assign link_active = state == STATE_ACTIVE || state == STATE_IDLE_ENTRY ||
      state == STATE_SLEEP || state == STATE_WAKE ||
      (state == STATE_RETRAIN && !retrain_from_init);
  assign peer_depth = peer_depth_q;

  // Idle is not started yet, so nothing is held or asleep
  assign hold_new = 1'b0;
  assign datapath_sleep = 1'b0;
  assign link_state = state;
  assign tx_width_status = link_down ? '0 : tx_width;
  assign rx_width_status = rx_known ? peer_width : '0;

  // Receive width is known from the far end's first flit until link-down
  always_ff @(posedge clk) begin
    if (rst || link_down) begin
      rx_known <= 1'b0;
    end else if (peer_flits) begin
      rx_known <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      link_up_event       <= 1'b0;
      link_down_event     <= 1'b0;
      train_timeout_event <= 1'b0;
      retrain_event       <= 1'b0;
      retrain_done        <= 1'b0;
    end else begin
      link_up_event       <= state == STATE_INIT && state_next == STATE_ACTIVE;
      link_down_event     <= go_down;
      train_timeout_event <= state == STATE_TRAIN && train_timeout_hit && link_en;
      retrain_event       <= state != STATE_RETRAIN && state_next == STATE_RETRAIN;
      retrain_done        <= state == STATE_RETRAIN && train_done && !go_down;
    end
  end

endmodule
