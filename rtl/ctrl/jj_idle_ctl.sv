// ============================================================================
// jj_idle_ctl.sv : Idle handshake, sleep and wake events
// ============================================================================

module jj_idle_ctl
  import jj_pkg::*;
#(
    localparam int unsigned RETRY_BITS = 16,
    localparam int unsigned TIMER_BITS = 20
) (
    input logic clk,
    input logic rst,

    // Configuration
    input logic                  idle_en,
    input logic [TIMER_BITS-1:0] idle_time,
    input logic [RETRY_BITS-1:0] retry_timeout,

    // Link state
    input logic active,
    input logic entry,
    input logic sleeping,
    input logic waking,
    input logic drop,
    input logic lanes_stopped,
    input logic far_quiet,

    // Conditions and wake events
    input logic replay_empty,
    input logic rx_busy,
    input logic tx_tvalid,
    input logic packer_busy,
    input logic tx_wake,
    input logic return_pending,
    input logic width_busy,
    input logic retrain_req,
    input logic phy_wake_det,
    input logic wire_flit,
    input logic flit_sent,
    input logic datapath_busy,
    input seq_t rx_ack,

    // Trusted peer header
    input logic peer_valid,
    input logic peer_data,
    input seq_t peer_seq,
    input msg_t peer_msg,

    // CONTROL requests
    output logic request_want,
    input  logic request_done,
    output logic ack_want,
    input  logic ack_done,
    output logic nak_want,
    input  logic nak_done,

    // Link state machine
    output logic agree,
    output logic tx_quiet,
    output logic rx_quiet,
    output logic sleep,
    output logic wake,
    output logic wake_own,
    output logic wake_ready,
    output logic hold_new
);

  localparam int unsigned CLOSING_FLITS = 16;
  localparam int unsigned DRAIN_FLITS = 16;
  localparam int unsigned FLIT_COUNT_BITS = $clog2(CLOSING_FLITS + 1);
  localparam int unsigned WAKE_SETTLE = 8;
  localparam int unsigned DATAPATH_DRAIN = 8;
  localparam int unsigned DRAIN_BITS = $clog2(DATAPATH_DRAIN + 1);
  localparam int unsigned SETTLE_BITS = $clog2(WAKE_SETTLE + 1);

  typedef enum logic [1:0] {
    MODE_NONE   = 2'd0,
    MODE_ASK    = 2'd1,
    MODE_ANSWER = 2'd2,
    MODE_AGREED = 2'd3
  } mode_e;

  mode_e mode;

  // ==========================================================================
  // Peer messages
  // ==========================================================================

  logic  ctl_peer;
  logic  idle_req_rx;
  logic  idle_ack_rx;
  logic  idle_nak_rx;

  assign ctl_peer    = peer_valid && msg_is_control(peer_msg);
  assign idle_req_rx = ctl_peer && msg_ctl_type(peer_msg) == CTL_IDLE_REQ;
  assign idle_ack_rx = ctl_peer && msg_ctl_type(peer_msg) == CTL_IDLE_ACK;
  assign idle_nak_rx = ctl_peer && msg_ctl_type(peer_msg) == CTL_IDLE_NAK;

  // ==========================================================================
  // Quiet time before a request
  // ==========================================================================

  logic                  quiet_ok;
  logic [TIMER_BITS-1:0] quiet_count;
  logic                  ask;

  assign quiet_ok = idle_en && active && mode == MODE_NONE && replay_empty && !rx_busy &&
      !tx_tvalid && !packer_busy && !tx_wake && !return_pending && !width_busy;
  assign ask = quiet_ok && quiet_count >= idle_time && !idle_req_rx;

  always_ff @(posedge clk) begin
    if (rst || !quiet_ok) begin
      quiet_count <= '0;
    end else if (quiet_count != '1) begin
      quiet_count <= quiet_count + 1'b1;
    end
  end

  // ==========================================================================
  // Answer to a far request
  // ==========================================================================
  // The conditions are checked two cycles after the header, once its ACK has
  // freed the replay entries that it covers.

  logic [1:0] check_stage;
  logic       check_null;
  seq_t       check_seq;
  logic       check;
  logic       accept;

  always_ff @(posedge clk) begin
    if (rst) begin
      check_stage <= '0;
      check_null  <= 1'b0;
      check_seq   <= '0;
    end else begin
      check_stage <= {check_stage[0], idle_req_rx};
      if (idle_req_rx) begin
        check_null <= !peer_data;
        check_seq  <= peer_seq;
      end
    end
  end

  assign check = check_stage[1];
  assign accept = active && check_null && check_seq == seq_t'(rx_ack + 1'b1) && replay_empty &&
      !rx_busy && !return_pending && !width_busy && !packer_busy;

  // ==========================================================================
  // Drain before IDLE_REQ or IDLE_ACK
  // ==========================================================================
  // With new flits held and the replay buffer empty, a data flit can still sit
  // in the builder pipeline or the lane FIFO. Waiting for DRAIN_FLITS null
  // flits in a row covers both, so the request can only land in a null flit.

  logic [$clog2(DRAIN_FLITS+1)-1:0] drain_count;
  logic                             drained;

  always_ff @(posedge clk) begin
    if (rst || mode == MODE_NONE || !replay_empty || flit_sent) begin
      drain_count <= '0;
    end else if (wire_flit && !drained) begin
      drain_count <= drain_count + 1'b1;
    end
  end

  assign drained = drain_count == ($clog2(DRAIN_FLITS + 1))'(DRAIN_FLITS);

  // ==========================================================================
  // Handshake
  // ==========================================================================

  logic                  agree_now;
  logic                  ack_seen;
  logic                  answering;
  logic [RETRY_BITS-1:0] repeat_timer;
  logic                  request_want_q;
  logic                  ack_want_q;
  logic                  nak_want_q;

  assign agree_now = (mode == MODE_ASK && (idle_ack_rx || (check && accept))) ||
      (mode == MODE_ANSWER && ack_done);

  // Agreement is registered before the state machine, because its inputs
  // include the scheduler's take and the receiver ACK, and the state machine
  // drives the lane transmit switch arm in the same cycle.
  always_ff @(posedge clk) begin
    if (rst || drop) begin
      agree <= 1'b0;
    end else begin
      agree <= agree_now;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || drop) begin
      mode      <= MODE_NONE;
      ack_seen  <= 1'b0;
      answering <= 1'b0;
    end else begin
      case (mode)
        MODE_NONE: begin
          if (check && accept) begin
            mode <= MODE_ANSWER;
          end else if (ask) begin
            mode <= MODE_ASK;
          end
        end
        MODE_ASK: begin
          if (agree_now) begin
            mode      <= MODE_AGREED;
            ack_seen  <= idle_ack_rx;
            answering <= !idle_ack_rx;
          end else if (idle_nak_rx) begin
            mode <= MODE_NONE;
          end
        end
        MODE_ANSWER: begin
          if (agree_now) begin
            mode      <= MODE_AGREED;
            answering <= 1'b1;
          end
        end
        default: begin
          if (idle_ack_rx) begin
            ack_seen <= 1'b1;
          end
          if (check) begin
            answering <= 1'b1;
          end
          if (tx_quiet) begin
            answering <= 1'b0;
          end
        end
      endcase
    end
  end

  // IDLE_REQ repeat
  always_ff @(posedge clk) begin
    if (rst || drop || mode != MODE_ASK) begin
      request_want_q <= 1'b0;
      repeat_timer   <= '0;
    end else if (request_done) begin
      request_want_q <= 1'b0;
      repeat_timer   <= retry_timeout;
    end else if (repeat_timer != '0) begin
      repeat_timer <= repeat_timer - 1'b1;
    end else if (drained && !idle_ack_rx && !idle_nak_rx) begin
      request_want_q <= 1'b1;
    end
  end

  // IDLE_ACK in every header it can take, from the drain until the lanes
  // sleep. The want stays high through each stamp, and through the cycle
  // of the registered agreement before IDLE_ENTRY, so the arbiter keeps it
  // loaded. A far wake moves IDLE_ENTRY to WAKE with the agreement kept, so
  // the repeat also stops once the state is no longer IDLE_ENTRY.
  always_ff @(posedge clk) begin
    if (rst || drop) begin
      ack_want_q <= 1'b0;
    end else begin
      ack_want_q <= drained && !tx_quiet &&
          (mode == MODE_ANSWER || (mode == MODE_AGREED && answering && (entry || agree)));
    end
  end

  // IDLE_NAK once per refused request
  always_ff @(posedge clk) begin
    if (rst || drop) begin
      nak_want_q <= 1'b0;
    end else if (nak_done) begin
      nak_want_q <= 1'b0;
    end else if (check && !accept && (mode == MODE_NONE || mode == MODE_ASK)) begin
      nak_want_q <= 1'b1;
    end
  end

  // The want registers clear one cycle after a drop, so the drop itself
  // withholds them from the arbiter in that cycle
  assign request_want = request_want_q && !drop;
  assign ack_want     = ack_want_q && !drop;
  assign nak_want     = nak_want_q && !drop;

  // ==========================================================================
  // Closing flits and sleep
  // ==========================================================================

  logic [FLIT_COUNT_BITS-1:0] closing;

  always_ff @(posedge clk) begin
    if (rst || drop || mode != MODE_AGREED) begin
      closing  <= '0;
      tx_quiet <= 1'b0;
      rx_quiet <= 1'b0;
    end else if (entry) begin
      if (wire_flit && closing != FLIT_COUNT_BITS'(CLOSING_FLITS)) begin
        closing <= closing + 1'b1;
      end
      if (closing == FLIT_COUNT_BITS'(CLOSING_FLITS) && replay_empty && (ack_seen || rx_quiet)) begin
        tx_quiet <= 1'b1;
      end
      if (far_quiet) begin
        rx_quiet <= 1'b1;
      end
    end
  end

  // Sleep stops the datapath clock, so it waits until the last flit has left
  // the builder, the receive pipeline and the reorder output. A unit stopped
  // with a flit inside would hold its valid outputs high towards the units
  // on the core clock. DATAPATH_DRAIN covers the longest run from a busy
  // signal to the last register that it loads.
  logic [DRAIN_BITS-1:0] datapath_quiet;
  logic                  datapath_drained;

  always_ff @(posedge clk) begin
    if (rst || !(entry && tx_quiet && lanes_stopped && rx_quiet) || datapath_busy) begin
      datapath_quiet <= '0;
    end else if (!datapath_drained) begin
      datapath_quiet <= datapath_quiet + 1'b1;
    end
  end

  assign datapath_drained = datapath_quiet == DRAIN_BITS'(DATAPATH_DRAIN);
  assign sleep = entry && tx_quiet && lanes_stopped && rx_quiet && datapath_drained;

  // ==========================================================================
  // Wake
  // ==========================================================================
  // The datapath wakes with the WAKE state, and training from SLEEP waits
  // WAKE_SETTLE cycles so that clocks and banks run before the first word.

  logic                   own_event;
  logic                   own_wake_q;
  logic [SETTLE_BITS-1:0] settle;

  assign own_event = tx_tvalid || packer_busy || tx_wake || return_pending || retrain_req;
  assign wake = sleeping && (own_event || phy_wake_det);

  always_ff @(posedge clk) begin
    if (rst || !(sleeping || waking)) begin
      own_wake_q <= 1'b0;
      settle     <= '0;
    end else begin
      if (wake) begin
        own_wake_q <= own_event;
      end
      if (waking && settle != SETTLE_BITS'(WAKE_SETTLE)) begin
        settle <= settle + 1'b1;
      end
    end
  end

  assign wake_own   = own_wake_q || (sleeping && own_event);
  assign wake_ready = waking && settle == SETTLE_BITS'(WAKE_SETTLE);
  assign hold_new   = mode != MODE_NONE;

endmodule
