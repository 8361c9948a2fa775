// ============================================================================
// jj_width_ctl.sv : Transmit and receive width changes
// ============================================================================

module jj_width_ctl
  import jj_pkg::*;
#(
    parameter  int unsigned LANES       = 16,
    localparam int unsigned RETRY_BITS  = 16,
    localparam int unsigned TIMER_BITS  = 20,
    localparam int unsigned THRESH_BITS = 8
) (
    input logic clk,
    input logic rst,

    // Configuration
    input logic                       auto_width,
    input logic [WIDTH_CODE_BITS-1:0] sw_width,
    input logic [    THRESH_BITS-1:0] width_up,
    input logic [    THRESH_BITS-1:0] width_down,
    input logic [     RETRY_BITS-1:0] retry_timeout,
    input logic [     TIMER_BITS-1:0] train_timeout,

    // Link state
    input logic start_ok,
    input logic tx_keep,
    input logic rx_keep,
    input logic train_fresh,
    input logic sequence_end,
    input logic tx_lanes_off,
    input logic flit_sent,

    // Trusted peer header
    input logic peer_valid,
    input msg_t peer_msg,

    // Transmit side
    output width_e             tx_width,
    output width_e             tx_width_next,
    output logic               tx_switch_arm,
    input  logic               tx_switch,
    input  seq_t               tx_switch_seq,
    output logic   [LANES-1:0] tx_returning,
    input  logic   [LANES-1:0] tx_trained,

    // Receive side
    input  width_e             rx_width,
    output width_e             rx_width_next,
    output logic               rx_switch_arm,
    input  logic               rx_switch_placed,
    input  logic               rx_switch,
    input  logic               rx_switch_seq_valid,
    input  seq_t               rx_switch_seq,
    input  logic   [LANES-1:0] rx_aligned,
    output logic   [LANES-1:0] rx_returning,

    // CONTROL requests
    output logic                    request_want,
    output logic [CTL_ARG_BITS-1:0] request_arg,
    input  logic                    request_done,
    output logic                    grant_want,
    output logic [CTL_ARG_BITS-1:0] grant_arg,
    input  logic                    grant_done,

    // Status and events
    output logic tx_busy,
    output logic tx_starting,
    output logic rx_busy,
    output seq_t tx_switch_seq_q,
    output seq_t rx_switch_seq_q,
    output logic change_event,
    output logic fail_event
);

  localparam int unsigned LANES_CODE = $clog2(LANES);
  localparam int unsigned WINDOW_BITS = 10;
  localparam int unsigned LOAD_BITS = WINDOW_BITS + 1;
  localparam int unsigned PRODUCT_BITS = LOAD_BITS + 9;
  localparam int unsigned FLITS_PER_LANE = 60;

  typedef enum logic [1:0] {
    TX_IDLE  = 2'd0,
    TX_TRAIN = 2'd1,
    TX_REQ   = 2'd2,
    TX_ARM   = 2'd3
  } tx_state_e;

  typedef enum logic [1:0] {
    RX_IDLE  = 2'd0,
    RX_ALIGN = 2'd1,
    RX_ARM   = 2'd2
  } rx_state_e;

  // ==========================================================================
  // Width helpers
  // ==========================================================================

  function automatic logic width_in_range(input logic [CTL_ARG_BITS-1:0] code);
    return code >= CTL_ARG_BITS'(WIDTH_X2) && code <= CTL_ARG_BITS'(LANES_CODE);
  endfunction

  // ==========================================================================
  // Load windows
  // ==========================================================================
  // D is compared one cycle after the end of each 1,024-cycle window with UP
  // or DOWN times the capacity, 60 flits per lane of the current width.

  logic   [ WINDOW_BITS-1:0] window;
  logic   [   LOAD_BITS-1:0] load;
  logic   [   LOAD_BITS-1:0] load_q;
  logic                      decide;
  logic   [PRODUCT_BITS-1:0] demand;
  logic   [PRODUCT_BITS-1:0] up_limit;
  logic   [PRODUCT_BITS-1:0] down_limit;
  width_e                    auto_target;
  width_e                    target;
  width_e                    tx_new;
  logic                      grant_late;

  always_ff @(posedge clk) begin
    if (rst) begin
      window <= '0;
      load   <= '0;
      load_q <= '0;
      decide <= 1'b0;
    end else begin
      window <= window + 1'b1;
      decide <= window == '1;
      if (window == '1) begin
        load_q <= load + LOAD_BITS'(flit_sent);
        load   <= '0;
      end else if (flit_sent) begin
        load <= load + 1'b1;
      end
    end
  end

  assign demand     = PRODUCT_BITS'(load_q) << THRESH_BITS;
  assign up_limit   = (PRODUCT_BITS'(width_up) * PRODUCT_BITS'(FLITS_PER_LANE)) << tx_width;
  assign down_limit = (PRODUCT_BITS'(width_down) * PRODUCT_BITS'(FLITS_PER_LANE)) << tx_width;

  // A window that ends during a change is not used, and a step that has not
  // started when the start conditions lapse, as at an idle decision, is
  // dropped. An abandoned step stays the target, so that windows asking for
  // it again do not count as a new target and no WIDTH_FAIL repeats.
  always_ff @(posedge clk) begin
    if (rst) begin
      auto_target <= WIDTH_X2;
    end else if (!auto_width || tx_busy || !start_ok) begin
      auto_target <= tx_switch || grant_late ? tx_new : tx_width;
    end else if (decide && start_ok) begin
      if (demand > up_limit && tx_width < width_e'(LANES_CODE)) begin
        auto_target <= width_e'(tx_width + 1'b1);
      end else if (demand < down_limit && tx_width > WIDTH_X2) begin
        auto_target <= width_e'(tx_width - 1'b1);
      end else begin
        auto_target <= tx_width;
      end
    end
  end

  assign target = auto_width ? auto_target : width_clamp(sw_width, LANES);

  // ==========================================================================
  // Transmitter
  // ==========================================================================

  tx_state_e                     tx_state;
  logic      [   RETRY_BITS-1:0] request_timer;
  logic      [   TIMER_BITS-1:0] grant_timer;
  logic                          requested;
  logic                          request_want_q;
  logic                          grant_rx;
  logic                          request_rx;
  logic                          tx_drop;
  logic      [ CTL_ARG_BITS-1:0] peer_arg;
  logic                          peer_control;
  logic      [CTL_TYPE_BITS-1:0] peer_type;
  logic                          failed;
  width_e                        failed_width;
  logic                          start;
  logic                          start_q;

  assign peer_arg = msg_ctl_arg(peer_msg);
  assign peer_control = peer_valid && msg_is_control(peer_msg);
  assign grant_rx = peer_control && peer_type == CTL_WIDTH_GRANT;
  assign peer_type = msg_ctl_type(peer_msg);
  assign request_rx = peer_control && peer_type == CTL_WIDTH_REQ && width_in_range(peer_arg);

  assign grant_late = tx_state == TX_REQ && requested && train_timeout != '0 &&
      grant_timer >= train_timeout;
  assign tx_drop = !tx_keep || grant_late;

  // An abandoned width is not requested again until the target moves or the
  // link leaves ACTIVE, so that a dead lane does not repeat WIDTH_FAIL forever
  assign start = start_ok && target != tx_width && !(failed && target == failed_width);

  // A change starts in the cycle after it becomes due. An idle decision in
  // the cycle where it becomes due then refuses it through start_ok, without
  // a path from the idle answer check into the transmit state.
  always_ff @(posedge clk) begin
    if (rst) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start;
    end
  end

  assign tx_starting = start && start_q;

  always_ff @(posedge clk) begin
    if (rst || train_fresh || !tx_keep || (failed && target != failed_width)) begin
      failed       <= 1'b0;
      failed_width <= WIDTH_X2;
    end else if (grant_late) begin
      failed       <= 1'b1;
      failed_width <= tx_new;
    end
  end

  // Width of a fresh training
  // Loaded at the end of a sequence whose last word was sent in link-down,
  // where lane transmit has ended the flit under way, so the lane enables
  // and the training width move together at the next boundary. With every
  // transmit lane off it is loaded at once.
  logic fresh_pending;
  logic fresh_load;

  assign fresh_load = (train_fresh && tx_lanes_off) || (fresh_pending && sequence_end);

  always_ff @(posedge clk) begin
    if (rst) begin
      fresh_pending <= 1'b0;
    end else if (train_fresh) begin
      fresh_pending <= !tx_lanes_off;
    end else if (sequence_end) begin
      fresh_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tx_state     <= TX_IDLE;
      tx_width     <= WIDTH_X2;
      tx_new       <= WIDTH_X2;
      tx_returning <= '0;
    end else begin
      if (fresh_load) begin
        tx_width <= width_clamp(sw_width, LANES);
      end else if (tx_switch) begin
        tx_width <= tx_new;
      end

      if (tx_switch || tx_drop) begin
        tx_state     <= TX_IDLE;
        tx_returning <= '0;
      end else begin
        case (tx_state)
          TX_IDLE: begin
            if (tx_starting) begin
              tx_new <= target;
              if (target > tx_width) begin
                tx_state     <= TX_TRAIN;
                tx_returning <= LANES'(width_mask(target, LANES) & ~width_mask(tx_width, LANES));
              end else begin
                tx_state <= TX_REQ;
              end
            end
          end
          // Lane transmit marks a lane once its RESEED word is on the wire,
          // so the first WIDTH_REQ follows a whole sequence on every lane
          TX_TRAIN: begin
            if ((tx_returning & ~tx_trained) == '0) begin
              tx_state <= TX_REQ;
            end
          end
          // Grants count only once the first WIDTH_REQ of this change is
          // stamped. An earlier grant answers the request of an older change.
          TX_REQ: begin
            if (requested && grant_rx && peer_arg == CTL_ARG_BITS'(tx_new)) begin
              tx_state <= TX_ARM;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // WIDTH_REQ repeat and the limit on a grant, counted from the first request
  always_ff @(posedge clk) begin
    if (rst || tx_drop || tx_state != TX_REQ) begin
      request_want_q <= 1'b0;
      request_timer  <= '0;
      grant_timer    <= '0;
      requested      <= 1'b0;
    end else begin
      if (request_done) begin
        request_want_q <= 1'b0;
        request_timer  <= retry_timeout;
        requested      <= 1'b1;
      end else if (request_timer != '0) begin
        request_timer <= request_timer - 1'b1;
      end else begin
        request_want_q <= 1'b1;
      end
      if (requested && grant_timer != '1) begin
        grant_timer <= grant_timer + 1'b1;
      end
    end
  end

  // The want register clears one cycle after a drop, so the drop itself
  // withholds it from the arbiter in that cycle
  assign request_want  = request_want_q && !tx_drop;
  assign request_arg   = CTL_ARG_BITS'(tx_new);
  assign tx_width_next = tx_state == TX_ARM ? tx_new : tx_width;
  assign tx_switch_arm = tx_state == TX_ARM && tx_keep;
  assign tx_busy       = tx_state != TX_IDLE;

  // ==========================================================================
  // Receiver
  // ==========================================================================
  // Returning lanes stay enabled while they align, for at most TRAIN_TIMEOUT
  // cycles. A repeated request for the armed width is granted again and keeps
  // the arm, because the countdown may already run. An arm that no countdown
  // header has placed within TRAIN_TIMEOUT cycles of the last request or
  // grant is dropped, because its transmitter has abandoned the change by
  // then, and never while a grant of its own still waits. A request for
  // another width that arrives while a grant waits is ignored, and the
  // transmitter's repeat is taken after the grant. The grant then always
  // names the width this end is ready for, and a widening is never granted
  // before its returning lanes align.

  rx_state_e                  rx_state;
  width_e                     rx_new;
  logic      [TIMER_BITS-1:0] rx_timer;
  logic                       align_done;
  logic                       rx_late;
  logic                       arm_held;
  logic                       arm_late;
  logic                       rx_drop;
  logic                       request_other;
  logic                       request_taken;
  logic                       request_new;
  logic                       grant_want_q;

  assign align_done    = (LANES'(width_mask(rx_new, LANES)) & ~rx_aligned) == '0;
  assign rx_late       = train_timeout != '0 && rx_timer >= train_timeout;
  assign arm_held      = rx_switch_placed || request_rx || grant_want_q;
  assign arm_late      = rx_state == RX_ARM && rx_late && !arm_held;
  assign rx_drop       = !rx_keep || arm_late;
  assign request_other = peer_arg != CTL_ARG_BITS'(rx_new);
  assign request_taken = request_rx && !(grant_want_q && request_other);
  assign request_new   = request_taken && (rx_state != RX_ARM || request_other);

  always_ff @(posedge clk) begin
    if (rst) begin
      rx_state     <= RX_IDLE;
      rx_new       <= WIDTH_X2;
      rx_returning <= '0;
      rx_timer     <= '0;
      grant_want_q <= 1'b0;
    end else begin
      if (grant_done) begin
        grant_want_q <= 1'b0;
      end
      if (request_rx || grant_done || rx_state == RX_IDLE) begin
        rx_timer <= '0;
      end else if (rx_timer != '1) begin
        rx_timer <= rx_timer + 1'b1;
      end
      if (rx_switch || rx_drop) begin
        rx_state     <= RX_IDLE;
        rx_returning <= '0;
        if (rx_drop) begin
          grant_want_q <= 1'b0;
        end
      end else if (request_new) begin
        rx_new <= width_e'(peer_arg);
        if (peer_arg > CTL_ARG_BITS'(rx_width)) begin
          rx_state <= RX_ALIGN;
          rx_returning <= LANES'(width_mask(
              width_e'(peer_arg), LANES
          ) & ~width_mask(
              rx_width, LANES
          ));
        end else begin
          rx_state     <= peer_arg == CTL_ARG_BITS'(rx_width) ? RX_IDLE : RX_ARM;
          rx_returning <= '0;
          grant_want_q <= 1'b1;
        end
      end else if (request_taken) begin
        grant_want_q <= 1'b1;
      end else if (rx_state == RX_ALIGN) begin
        if (align_done) begin
          rx_state <= RX_ARM;
          grant_want_q <= 1'b1;
        end else if (rx_late) begin
          rx_state     <= RX_IDLE;
          rx_returning <= '0;
        end
      end
    end
  end

  // A late arm never drops a waiting grant, so rx_keep alone withholds it
  // from the arbiter in the cycle of a drop
  assign grant_want    = grant_want_q && rx_keep;
  assign grant_arg     = CTL_ARG_BITS'(rx_new);
  assign rx_width_next = rx_state == RX_ARM ? rx_new : rx_width;
  assign rx_switch_arm = rx_state == RX_ARM && rx_keep;
  assign rx_busy       = rx_state != RX_IDLE;

  // ==========================================================================
  // Status and events
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst) begin
      tx_switch_seq_q <= '0;
      rx_switch_seq_q <= '0;
      change_event    <= 1'b0;
      fail_event      <= 1'b0;
    end else begin
      if (tx_switch) begin
        tx_switch_seq_q <= tx_switch_seq;
      end
      if (rx_switch_seq_valid) begin
        rx_switch_seq_q <= rx_switch_seq;
      end
      change_event <= tx_switch || rx_switch;
      fail_event   <= grant_late && !tx_switch;
    end
  end

endmodule
