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
    input logic                       auto_width,
    input logic                       idle_en,
    input logic [WIDTH_CODE_BITS-1:0] sw_width,
    input logic                       retrain_req,
    input logic [     RETRY_BITS-1:0] retry_timeout,
    input logic [     TIMER_BITS-1:0] train_timeout,
    input logic [     TIMER_BITS-1:0] health_timeout,
    input logic [     TIMER_BITS-1:0] idle_time,
    input logic [     TIMER_BITS-1:0] crc_window,
    input logic [    THRESH_BITS-1:0] crc_threshold,
    input logic [    THRESH_BITS-1:0] width_up,
    input logic [    THRESH_BITS-1:0] width_down,

    // PHY
    input  logic             phy_tx_strobe,
    input  logic [LANES-1:0] phy_rx_lane_up,
    output logic [LANES-1:0] phy_tx_lane_en,
    output logic [LANES-1:0] phy_rx_lane_en,
    output logic             phy_wake_req,
    input  logic             phy_wake_det,

    // Lanes
          jj_lane_ctl_if.pm             lane,
    input logic             [LANES-1:0] rx_ts_lanes,
    input logic                         rx_ts_framed,
    input logic                         rx_flit,
    input logic                         flit_sent,
    input logic                         wire_flit,

    // Peer headers, CONTROL requests and credit init
          jj_peer_if.dst   peer,
          jj_ctl_msg_if.pm ctl,
    input logic            peer_heard,

    // Receive errors
    input logic crc_fail,
    input logic rx_framing,

    // Idle conditions and wake events
    input logic replay_empty,
    input logic rx_busy,
    input logic packer_busy,
    input logic tx_tvalid,
    input logic tx_wake,
    input logic return_pending,
    input logic datapath_busy,
    input seq_t rx_ack,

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
    output logic                       width_busy,
    output seq_t                       tx_switch_seq,
    output seq_t                       rx_switch_seq,

    // Interrupt and counter events
    output logic link_up_event,
    output logic link_down_event,
    output logic train_timeout_event,
    output logic retrain_event,
    output logic width_change_event,
    output logic width_fail_event,
    output logic idle_enter_event,
    output logic idle_exit_event
);

  localparam int unsigned PHASE_BITS = $clog2(TS_SEQ_WORDS);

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
  // Own depth code
  // ==========================================================================

  function automatic depth_code_e own_depth();
    depth_code_e code;
    if (DEPTH >= 256) begin
      code = DEPTH_256;
    end else if (DEPTH >= 128) begin
      code = DEPTH_128;
    end else begin
      code = DEPTH_64;
    end
    return code;
  endfunction

  // ==========================================================================
  // State registers
  // ==========================================================================

  state_e                  state;
  logic                    training;
  logic                    retrain_send;
  logic                    retrain_from_init;
  width_e                  tx_width;
  logic   [PHASE_BITS-1:0] phase;
  logic                    lane_flits;
  logic                    lane_training;
  logic   [RETRY_BITS-1:0] repeat_timer;
  logic                    init_done_seen;
  logic                    rx_known;
  logic                    answer_pending;

  logic                    idle_tx_quiet;
  logic                    idle_rx_quiet;
  logic                    idle_agree;
  logic                    fresh_timeout;
  logic                    idle_sleep;
  logic                    idle_wake;
  logic                    wake_own;
  logic                    wake_ready;
  logic                    idle_hold;
  logic                    idle_loaded;
  state_e                  state_next;
  logic                    start_training;
  width_e                  rx_width_next;

  // Training status
  jj_train_if #(.LANES(LANES)) train ();

  // ==========================================================================
  // Wire-word phase and lane flit mirror
  // ==========================================================================
  // Lane transmit starts and stops flits and training where the wire-word
  // count is a multiple of TS_SEQ_WORDS. Its count runs from the same reset on
  // the same strobe, so a local copy of the low bits tells when flits really
  // stop and which sequences really carry training words.

  logic sequence_start;
  logic sequence_end;
  logic flits_request;

  assign sequence_start = phy_tx_strobe && phase == '0;
  assign sequence_end = phy_tx_strobe && phase == PHASE_BITS'(TS_SEQ_WORDS - 1);
  assign flits_request = !training && state != STATE_DISABLED && state != STATE_SLEEP &&
      state != STATE_WAKE && !(state == STATE_IDLE_ENTRY && idle_tx_quiet);

  always_ff @(posedge clk) begin
    if (rst) begin
      phase         <= '0;
      lane_flits    <= 1'b0;
      lane_training <= 1'b0;
    end else if (phy_tx_strobe) begin
      phase <= phase + 1'b1;
      if (phase == '0) begin
        lane_flits    <= flits_request;
        lane_training <= training;
      end
    end
  end

  // ==========================================================================
  // Triggers
  // ==========================================================================
  // Retrain triggers act in INIT, ACTIVE and IDLE_ENTRY, except a lost lane,
  // which is how a far end going to sleep looks. The health timer stops once
  // the far lanes are quiet. A lost lane needs no far first flit, because a
  // lane that drops after this end completes cannot realign once the far
  // training ends. Lanes above the far width are never watched.

  logic running;
  logic linked;
  logic ctl_peer;
  logic init_done_rx;
  logic retrain_rx;
  logic lane_lost;
  logic [LANES-1:0] watched_lanes;
  logic [LANES-1:0] lane_up_q;
  logic ts_in_flits;
  logic own_trigger;
  logic peer_trigger;
  logic own_held;
  logic peer_held;
  logic own_retrain;
  logic peer_retrain;
  logic peer_joined;
  logic train_done;
  logic health_run;

  assign running      = state == STATE_INIT || state == STATE_ACTIVE;
  assign linked       = running || state == STATE_IDLE_ENTRY;
  assign health_run   = running || (state == STATE_IDLE_ENTRY && !idle_rx_quiet);
  assign ctl_peer     = peer.valid && msg_is_control(peer.hdr.msg);
  assign init_done_rx = ctl_peer && msg_ctl_type(peer.hdr.msg) == CTL_INIT_DONE;
  assign retrain_rx   = ctl_peer && msg_ctl_type(peer.hdr.msg) == CTL_RETRAIN;

  assign lane_lost    = running && (watched_lanes & ~lane_up_q) != '0;
  assign ts_in_flits  = train.ts_in_flits;

  assign own_trigger  = linked && (retrain_req || train.health_hit || train.crc_hit || lane_lost);
  assign peer_trigger = linked && (retrain_rx || ts_in_flits || train.peer_unaligned);
  assign own_retrain  = !ctl.countdown && (own_trigger || own_held);
  assign peer_retrain = !ctl.countdown && (peer_trigger || peer_held);
  assign peer_joined  = state == STATE_RETRAIN && !training && (retrain_rx || ts_in_flits);
  assign train_done   = train.final_sequence && sequence_end;

  // A lost lane retrains one cycle late. The PHY port would otherwise reach
  // the lane transmit switch arm through the state machine in one cycle.
  always_ff @(posedge clk) begin
    if (rst) begin
      lane_up_q <= '0;
    end else begin
      lane_up_q <= phy_rx_lane_up;
    end
  end

  // Retrain held in a countdown
  // The far receiver may place the switch flit from countdown 31 on, so the
  // switch flit must still go out at the new width. A trigger that arises
  // once the countdown runs is kept until the switch flit is taken, and a
  // link-down still acts at once.
  always_ff @(posedge clk) begin
    if (rst || !ctl.countdown || state_next != STATE_ACTIVE) begin
      own_held  <= 1'b0;
      peer_held <= 1'b0;
    end else begin
      own_held  <= own_held || own_trigger;
      peer_held <= peer_held || peer_trigger;
    end
  end

  // ==========================================================================
  // Training progress and link health
  // ==========================================================================

  logic own_live;

  assign own_live = state != STATE_TRAIN;

  jj_train_ctl #(
      .LANES(LANES)
  ) u_train_ctl (
      .clk           (clk),
      .rst           (rst),
      .train_timeout (train_timeout),
      .health_timeout(health_timeout),
      .crc_window    (crc_window),
      .crc_threshold (crc_threshold),
      .enabled       (state != STATE_DISABLED),
      .own_live      (own_live),
      .waking        (state == STATE_WAKE),
      .in_init       (state == STATE_INIT),
      .linked        (linked),
      .health_run    (health_run),
      .training      (training),
      .start_training(start_training),
      .rx_width_next (rx_width_next),
      .sequence_start(sequence_start),
      .sequence_end  (sequence_end),
      .lane_training (lane_training),
      .rx_aligned    (lane.rx_aligned[LANES-1:0]),
      .rx_ts_valid   (lane.rx_ts_valid),
      .rx_ts_width   (lane.rx_ts_width),
      .rx_ts_depth   (lane.rx_ts_depth),
      .rx_ts_live    (lane.rx_ts_live),
      .rx_ts_aligned (lane.rx_ts_aligned),
      .rx_switch     (lane.rx_switch),
      .peer          (peer),
      .rx_ts_lanes   (rx_ts_lanes),
      .rx_ts_framed  (rx_ts_framed),
      .rx_flit       (rx_flit),
      .crc_fail      (crc_fail),
      .train         (train)
  );

  // ==========================================================================
  // CONTROL requests
  // ==========================================================================
  // The scheduler is held in reset while the lanes carry no flits, and the
  // request register is cleared only then, so a request is never withdrawn
  // while the scheduler can stamp it.

  localparam int unsigned SOURCE_RETRAIN = 0;
  localparam int unsigned SOURCE_INIT_ANSWER = 1;
  localparam int unsigned SOURCE_INIT_DONE = 2;
  localparam int unsigned SOURCE_WIDTH_REQ = 3;
  localparam int unsigned SOURCE_WIDTH_GRANT = 4;
  localparam int unsigned SOURCE_IDLE_REQ = 5;
  localparam int unsigned SOURCE_IDLE_ACK = 6;
  localparam int unsigned SOURCE_IDLE_NAK = 7;
  localparam int unsigned SOURCES = 8;

  logic      [     SOURCES-1:0]                   want;
  ctl_type_e [     SOURCES-1:0]                   kind;
  logic      [     SOURCES-1:0][CTL_ARG_BITS-1:0] arg;
  logic      [     SOURCES-1:0]                   done;
  logic                                           retrain_stamped;
  logic      [CTL_ARG_BITS-1:0]                   width_req_arg;
  logic      [CTL_ARG_BITS-1:0]                   width_grant_arg;
  logic                                           width_req_want;
  logic                                           width_grant_want;
  logic                                           idle_req_want;
  logic                                           idle_ack_want;
  logic                                           idle_nak_want;

  assign sched_hold = !lane_flits && !flits_request && !train.final_sequence;

  assign want = {
    idle_nak_want,
    idle_ack_want,
    idle_req_want,
    width_grant_want,
    width_req_want,
    state == STATE_INIT && peer_heard && repeat_timer == '0,
    state == STATE_ACTIVE && answer_pending,
    state == STATE_RETRAIN && retrain_send && !training
  };

  assign kind = {
    CTL_IDLE_NAK,
    CTL_IDLE_ACK,
    CTL_IDLE_REQ,
    CTL_WIDTH_GRANT,
    CTL_WIDTH_REQ,
    CTL_INIT_DONE,
    CTL_INIT_DONE,
    CTL_RETRAIN
  };
  assign arg = {
    CTL_ARG_BITS'(0),
    CTL_ARG_BITS'(0),
    CTL_ARG_BITS'(0),
    width_grant_arg,
    width_req_arg,
    CTL_ARG_BITS'(0),
    CTL_ARG_BITS'(1),
    CTL_ARG_BITS'(0)
  };

  jj_ctl_arb #(
      .SOURCES(SOURCES)
  ) u_ctl_arb (
      .clk      (clk),
      .rst      (rst),
      .clear    (sched_hold),
      .want     (want),
      .kind     (kind),
      .arg      (arg),
      .done     (done),
      .req_valid(ctl.req_valid),
      .req_type (ctl.req_type),
      .req_arg  (ctl.req_arg),
      .req_again(ctl.req_again),
      .req_ready(ctl.req_ready)
  );

  assign retrain_stamped = done[SOURCE_RETRAIN];

  // INIT_DONE repeat and answers
  always_ff @(posedge clk) begin
    if (rst || link_down) begin
      repeat_timer   <= '0;
      init_done_seen <= 1'b0;
      answer_pending <= 1'b0;
    end else begin
      if (done[SOURCE_INIT_DONE]) begin
        repeat_timer <= retry_timeout == '0 ? RETRY_BITS'(1) : retry_timeout;
      end else if (repeat_timer != '0) begin
        repeat_timer <= repeat_timer - 1'b1;
      end
      if (init_done_rx) begin
        init_done_seen <= 1'b1;
      end
      if (init_done_rx && msg_ctl_arg(peer.hdr.msg) == '0) begin
        answer_pending <= 1'b1;
      end else if (done[SOURCE_INIT_ANSWER]) begin
        answer_pending <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Width changes
  // ==========================================================================

  logic [LANES-1:0] tx_returning;
  logic [LANES-1:0] rx_returning;
  logic [LANES-1:0] next_mask;
  logic width_start_ok;
  logic width_tx_keep;
  logic width_rx_keep;
  logic rx_follows;
  logic train_fresh;
  logic width_tx_busy;
  logic width_tx_starting;
  logic width_rx_busy;
  logic width_req_stamped;

  assign width_start_ok = state == STATE_ACTIVE && !training && !hold_new;
  // ACTIVE stays ACTIVE exactly when no exit of the state machine fires.
  // The terms are those of its ACTIVE branch, so the transmit arm does not
  // see the end of training, which follows the PHY word strobe in the same
  // cycle and would otherwise reach the lane output through the next state.
  assign width_tx_keep = state == STATE_ACTIVE && link_en && !rx_framing && !train.peer_fresh &&
      !fresh_timeout && !own_retrain && !peer_retrain && !idle_agree;
  assign width_rx_keep = (running && (state_next == STATE_INIT || state_next == STATE_ACTIVE)) ||
      rx_follows;
  assign train_fresh = state_next == STATE_TRAIN && start_training;

  // A WIDTH_REQ of an abandoned change can still wait in the request register
  // when the next change starts, so only a stamp of the current width counts
  assign width_req_stamped = done[SOURCE_WIDTH_REQ] && ctl.req_arg == width_req_arg;

  // Receive change through a retrain
  // The far transmitter holds a retrain until its switch flit, so a receiver
  // that starts a retrain keeps its arm until far training reaches lane 0.
  // Returning lanes carry training words beside the flits before that.
  assign rx_follows = state_next == STATE_RETRAIN && !(training && train.peer_framed);

  jj_width_ctl #(
      .LANES(LANES)
  ) u_width_ctl (
      .clk                (clk),
      .rst                (rst),
      .auto_width         (auto_width),
      .sw_width           (sw_width),
      .width_up           (width_up),
      .width_down         (width_down),
      .retry_timeout      (retry_timeout),
      .train_timeout      (train_timeout),
      .start_ok           (width_start_ok),
      .tx_keep            (width_tx_keep),
      .rx_keep            (width_rx_keep),
      .train_fresh        (train_fresh),
      .sequence_end       (sequence_end),
      .tx_lanes_off       (phy_tx_lane_en == '0),
      .flit_sent          (flit_sent),
      .peer_valid         (peer.valid),
      .peer_msg           (peer.hdr.msg),
      .tx_width           (tx_width),
      .tx_width_next      (lane.tx_width_next),
      .tx_switch_arm      (lane.tx_switch_arm),
      .tx_switch          (lane.tx_switch),
      .tx_switch_seq      (lane.tx_switch_seq),
      .tx_returning       (tx_returning),
      .tx_trained         (lane.tx_trained[LANES-1:0]),
      .rx_width           (width_clamp(train.peer_width, LANES)),
      .rx_width_next      (rx_width_next),
      .rx_switch_arm      (lane.rx_switch_arm),
      .rx_switch_placed   (lane.rx_switch_placed),
      .rx_switch          (lane.rx_switch),
      .rx_switch_seq_valid(lane.rx_switch_seq_valid),
      .rx_switch_seq      (lane.rx_switch_seq),
      .rx_aligned         (lane.rx_aligned[LANES-1:0]),
      .rx_returning       (rx_returning),
      .request_want       (width_req_want),
      .request_arg        (width_req_arg),
      .request_done       (width_req_stamped),
      .grant_want         (width_grant_want),
      .grant_arg          (width_grant_arg),
      .grant_done         (done[SOURCE_WIDTH_GRANT]),
      .tx_busy            (width_tx_busy),
      .tx_starting        (width_tx_starting),
      .rx_busy            (width_rx_busy),
      .tx_switch_seq_q    (tx_switch_seq),
      .rx_switch_seq_q    (rx_switch_seq),
      .change_event       (width_change_event),
      .fail_event         (width_fail_event)
  );

  assign lane.rx_width_next = rx_width_next;

  // Lanes above LANES never train
  if (LANES < MAX_LANES) begin : g_unused_trained
    logic unused_trained;
    assign unused_trained = ^lane.tx_trained[MAX_LANES-1:LANES];
  end

  // Leaving lanes of a placed narrowing are no longer watched for lane loss
  assign next_mask = LANES'(width_mask(rx_width_next, LANES));
  assign watched_lanes = lane.rx_switch_placed ? train.peer_mask & next_mask : train.peer_mask;
  assign width_busy = width_tx_busy || width_tx_starting;

  // ==========================================================================
  // Low-power idle
  // ==========================================================================

  logic idle_drop;
  logic far_quiet;

  assign idle_drop = state_next == STATE_RETRAIN || state_next == STATE_TRAIN ||
      state_next == STATE_DISABLED || (state == STATE_WAKE && state_next == STATE_ACTIVE);
  assign far_quiet = (train.peer_mask & phy_rx_lane_up) == '0;

  jj_idle_ctl u_idle_ctl (
      .clk           (clk),
      .rst           (rst),
      .idle_en       (idle_en),
      .idle_time     (idle_time),
      .retry_timeout (retry_timeout),
      .active        (state == STATE_ACTIVE && !training),
      .entry         (state == STATE_IDLE_ENTRY),
      .sleeping      (state == STATE_SLEEP),
      .waking        (state == STATE_WAKE),
      .drop          (idle_drop),
      .lanes_stopped (!lane_flits),
      .far_quiet     (far_quiet),
      .replay_empty  (replay_empty),
      .rx_busy       (rx_busy),
      .tx_tvalid     (tx_tvalid),
      .packer_busy   (packer_busy),
      .tx_wake       (tx_wake),
      .return_pending(return_pending),
      .width_busy    (width_busy || width_rx_busy),
      .retrain_req   (retrain_req),
      .phy_wake_det  (phy_wake_det),
      .wire_flit     (wire_flit),
      .flit_sent     (flit_sent),
      .datapath_busy (datapath_busy),
      .rx_ack        (rx_ack),
      .peer_valid    (peer.valid),
      .peer_data     (peer.hdr.data),
      .peer_seq      (peer.hdr.seq),
      .peer_msg      (peer.hdr.msg),
      .request_want  (idle_req_want),
      .request_done  (done[SOURCE_IDLE_REQ]),
      .ack_want      (idle_ack_want),
      .ack_done      (done[SOURCE_IDLE_ACK]),
      .nak_want      (idle_nak_want),
      .nak_done      (done[SOURCE_IDLE_NAK]),
      .agree         (idle_agree),
      .tx_quiet      (idle_tx_quiet),
      .rx_quiet      (idle_rx_quiet),
      .sleep         (idle_sleep),
      .wake          (idle_wake),
      .wake_own      (wake_own),
      .wake_ready    (wake_ready),
      .hold_new      (idle_hold)
  );

  // ==========================================================================
  // Link state machine
  // ==========================================================================

  logic go_down;
  logic quiet_retrain;
  logic wake_request;

  // Training timeouts that restart TRAIN without a link-down
  assign fresh_timeout = train.train_timeout_hit && (state == STATE_TRAIN || state == STATE_INIT);

  // Once the closing flits have stopped, an own retrain trains at once and
  // sends no RETRAIN. Its flit would start on lanes whose clocks are still
  // gated, and the far receiver has lost those lanes anyway.
  assign quiet_retrain = state == STATE_IDLE_ENTRY && idle_tx_quiet;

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
          if (train.train_timeout_hit) begin
            start_training = 1'b1;
          end else if (train_done) begin
            state_next = STATE_INIT;
          end
        end
        STATE_INIT, STATE_ACTIVE, STATE_IDLE_ENTRY: begin
          if (rx_framing || train.peer_fresh) begin
            go_down = 1'b1;
          end else if (fresh_timeout) begin
            state_next     = STATE_TRAIN;
            start_training = 1'b1;
          end else if (own_retrain || peer_retrain) begin
            state_next     = STATE_RETRAIN;
            start_training = peer_retrain || quiet_retrain;
          end else if (state == STATE_INIT && peer_heard && init_done_seen) begin
            state_next = STATE_ACTIVE;
          end else if (state == STATE_ACTIVE && idle_agree) begin
            state_next = STATE_IDLE_ENTRY;
          end else if (state == STATE_IDLE_ENTRY && phy_wake_det) begin
            state_next     = STATE_WAKE;
            start_training = 1'b1;
          end else if (state == STATE_IDLE_ENTRY && idle_sleep) begin
            state_next = STATE_SLEEP;
          end
        end
        // A framing error in SLEEP waits for WAKE
        STATE_SLEEP: begin
          if (idle_wake) begin
            state_next = STATE_WAKE;
          end
        end
        STATE_WAKE, STATE_RETRAIN: begin
          if (rx_framing || train.train_timeout_hit || train.peer_fresh) begin
            go_down = 1'b1;
          end else if (state == STATE_WAKE && !training) begin
            start_training = wake_ready;
          end else if (state == STATE_RETRAIN && !training &&
                       (peer_joined || retrain_stamped)) begin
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
    end else begin
      state <= state_next;
      if (state_next == STATE_DISABLED) begin
        training <= 1'b0;
      end else if (start_training) begin
        training <= 1'b1;
      end else if (train_done) begin
        training <= 1'b0;
      end
      if (state != STATE_RETRAIN && state_next == STATE_RETRAIN) begin
        retrain_send      <= own_retrain && !start_training;
        retrain_from_init <= state == STATE_INIT;
      end else if (start_training || state_next != STATE_RETRAIN) begin
        retrain_send <= 1'b0;
      end
    end
  end

  // TRAIN raises phy_wake_req as well, so that a far end left asleep by a
  // reset or a LINK_EN pulse of this end wakes, finds LIVE = 0 and trains
  assign wake_request = state_next == STATE_TRAIN || state_next == STATE_RETRAIN ||
      (state_next == STATE_WAKE && wake_own);

  // ==========================================================================
  // Lane control
  // ==========================================================================
  // Returning lanes of a widening train beside the flits of the active lanes.

  logic [LANES-1:0] tx_mask;
  logic [LANES-1:0] tx_train;
  logic [LANES-1:0] tx_sequence_train;
  logic [LANES-1:0] tx_lanes_used;
  logic [LANES-1:0] tx_lanes_next;
  logic [LANES-1:0] rx_lanes_next;
  logic             lanes_off;

  assign tx_mask  = LANES'(width_mask(tx_width, LANES));
  assign tx_train = training ? tx_mask : tx_returning;

  assign lane.tx_width = tx_width;
  assign lane.tx_train = MAX_LANES'(tx_train);
  // Training words held into DISABLED carry LIVE = 0, because the write of
  // LINK_EN has discarded the link-layer state
  assign lane.tx_live = own_live && state != STATE_DISABLED;
  assign lane.tx_aligned = train.aligned_mark;
  assign lane.tx_depth = own_depth();
  assign lane.tx_flits = flits_request;
  assign lane.rx_width = width_clamp(train.peer_width, LANES);

  assign lanes_off = state == STATE_DISABLED || state == STATE_SLEEP ||
      (state == STATE_WAKE && !training);

  // Closing lanes are disabled at the boundary where their flits stop,
  // because a word sent after it would reach the far end as a broken flit
  always_comb begin
    if (lanes_off || (state == STATE_IDLE_ENTRY && idle_tx_quiet &&
                      (!lane_flits || phase == '0))) begin
      tx_lanes_used = '0;
    end else begin
      tx_lanes_used = tx_mask | tx_returning;
    end
  end

  // Lanes training in this sequence
  always_ff @(posedge clk) begin
    if (rst) begin
      tx_sequence_train <= '0;
    end else if (sequence_start) begin
      tx_sequence_train <= tx_train & phy_tx_lane_en;
    end
  end

  // A lane that trains stays enabled to the end of its sequence, so its last
  // word is the RESEED word, whether a dropped widening, a link-down or a
  // write of LINK_EN to 0 ends its use
  assign tx_lanes_next = phase == '0 ? tx_lanes_used : tx_lanes_used | tx_sequence_train;

  always_comb begin
    if (lanes_off || (state == STATE_IDLE_ENTRY && idle_rx_quiet)) begin
      rx_lanes_next = '0;
    end else if (!train.peer_flits) begin
      rx_lanes_next = '1;
    end else begin
      rx_lanes_next = train.peer_mask | rx_returning;
    end
  end

  // Transmit lanes change only after a strobe, on a word-slot boundary
  always_ff @(posedge clk) begin
    if (rst) begin
      phy_tx_lane_en <= '0;
      phy_rx_lane_en <= '0;
      phy_wake_req   <= 1'b0;
      datapath_sleep <= 1'b0;
    end else begin
      if (phy_tx_strobe) begin
        phy_tx_lane_en <= tx_lanes_next;
      end
      phy_rx_lane_en <= rx_lanes_next;
      phy_wake_req   <= wake_request;
      datapath_sleep <= state_next == STATE_SLEEP;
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
  assign peer_depth = train.peer_depth;

  // An IDLE_REQ or IDLE_ACK already loaded for the scheduler is stamped even
  // after a retrain drops the agreement, so new data stays held until it is
  // gone and the message still rides on a null flit
  assign idle_loaded = ctl.req_valid && (ctl.req_type == CTL_IDLE_REQ ||
                                         ctl.req_type == CTL_IDLE_ACK);
  assign hold_new = idle_hold || idle_loaded;
  assign link_state = state;
  assign tx_width_status = link_down ? '0 : tx_width;
  assign rx_width_status = rx_known ? train.peer_width : '0;

  // Receive width is known from the far end's first flit until link-down
  always_ff @(posedge clk) begin
    if (rst || link_down) begin
      rx_known <= 1'b0;
    end else if (train.peer_flits) begin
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
      idle_enter_event    <= 1'b0;
      idle_exit_event     <= 1'b0;
    end else begin
      link_up_event       <= state == STATE_INIT && state_next == STATE_ACTIVE;
      link_down_event     <= go_down;
      train_timeout_event <= fresh_timeout && link_en;
      retrain_event       <= state != STATE_RETRAIN && state_next == STATE_RETRAIN;
      retrain_done        <= state == STATE_RETRAIN && train_done && !go_down;
      idle_enter_event    <= state != STATE_SLEEP && state_next == STATE_SLEEP;
      idle_exit_event     <= state == STATE_WAKE && state_next == STATE_ACTIVE;
    end
  end

endmodule
