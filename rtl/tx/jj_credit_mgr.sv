// ============================================================================
// jj_credit_mgr.sv : Per-class credit counters and init handshake
// ============================================================================

module jj_credit_mgr
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input logic clk,
    input logic rst,

    // Link state from the power manager
    input logic link_down,

    // Advertised totals of the local receiver, 67 to 1,020
    input logic [CLASSES-1:0][CREDIT_BITS-1:0] adv_credits,

    // Transmit credits, returns to the scheduler, peer headers
    jj_credit_if.mgr     credit,
    jj_credit_ret_if.mgr ret,
    jj_peer_if.dst       peer,

    // Receive side: credits of packets delivered in this cycle's RX stream
    // handshake, credits released by the TL, and the held count
    input  logic [CLASSES-1:0][          8:0] rx_delivered,
    input  logic [CLASSES-1:0][          6:0] rx_release,
    output logic [CLASSES-1:0][CREDIT_BITS:0] held_count,

    // Init handshake and idle
    output logic peer_heard,
    output logic return_pending,

    // Protocol errors, one pulse per event
    output logic return_error,
    output logic release_error,
    output logic overrun_error
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned HELD_BITS = CREDIT_BITS + 1;
  localparam int unsigned AVAIL_BITS = HELD_BITS + 1;
  localparam int unsigned SUM_BITS = CREDIT_BITS + 2;

  typedef logic [CREDIT_VALUE_BITS-1:0] value_t;

  // ==========================================================================
  // Peer CREDIT message
  // ==========================================================================

  logic         peer_credit;
  logic   [1:0] peer_class;
  value_t       peer_value;

  assign peer_credit = peer.valid && msg_is_credit(peer.hdr.msg) && !link_down;
  assign peer_class  = msg_credit_class(peer.hdr.msg);
  assign peer_value  = msg_arg8(peer.hdr.msg);

  // ==========================================================================
  // Transmit direction
  // ==========================================================================
  // The first CREDIT of a class after link-down is the grant. Later ones add
  // four times the difference. A return that would lift the available count
  // above CREDITS_MAX is refused, because the peer may still return credits
  // its transaction layer held across a link-down and its own total is not
  // known here. The check is made after the consumption of the same cycle,
  // so that consumption raises the ceiling of the sum.

  logic [CLASSES-1:0][      CREDIT_BITS-1:0] avail;
  logic [CLASSES-1:0][CREDIT_VALUE_BITS-1:0] seen;
  logic [CLASSES-1:0]                        heard;
  logic [CLASSES-1:0]                        class_hit;
  logic [CLASSES-1:0]                        return_bad;
  logic [CLASSES-1:0][      CREDIT_BITS-1:0] return_add;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      value_t                return_units;
      logic   [SUM_BITS-1:0] sum;
      logic   [SUM_BITS-1:0] ceiling;
      class_hit[c]  = peer_credit && peer_class == 2'(c);
      return_units  = peer_value - seen[c];
      return_add[c] = {return_units, 2'b00};
      sum           = SUM_BITS'(avail[c]) + SUM_BITS'(return_add[c]);
      ceiling       = SUM_BITS'(CREDITS_MAX) + SUM_BITS'(credit.consume[c]);
      return_bad[c] = class_hit[c] && heard[c] && sum > ceiling;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      if (rst || link_down) begin
        avail[c] <= '0;
        seen[c]  <= '0;
        heard[c] <= 1'b0;
      end else if (class_hit[c] && !heard[c]) begin
        avail[c] <= {peer_value, 2'b00};
        seen[c]  <= peer_value;
        heard[c] <= 1'b1;
      end else if (class_hit[c]) begin
        avail[c] <= avail[c] - CREDIT_BITS'(credit.consume[c]) +
            (return_bad[c] ? '0 : return_add[c]);
        seen[c] <= peer_value;
      end else begin
        avail[c] <= avail[c] - CREDIT_BITS'(credit.consume[c]);
      end
    end
  end

  assign credit.avail = avail;

  assign peer_heard   = &heard;

  // ==========================================================================
  // Receive direction
  // ==========================================================================
  // Credits held by the transaction layer survive link-down. While the link
  // is down the returned count follows the advertised total minus that
  // count, so the first CREDIT after link-up grants only free space. A held
  // count above the total, left by a peer overrun, grants nothing.
  //
  // A release may free credits delivered in the same cycle. The delivery
  // comes late, straight from the RX stream handshake, so every result below
  // is one multi-operand sum after it, and the sign of held + delivery -
  // release only selects between sums formed in parallel. Sums carry one
  // bit above AVAIL_BITS as their sign.

  typedef logic [AVAIL_BITS:0] sum_t;

  logic [CLASSES-1:0][        HELD_BITS-1:0] held;
  logic [CLASSES-1:0][        HELD_BITS-1:0] held_next;
  sum_t [CLASSES-1:0]                        held_diff;
  sum_t [CLASSES-1:0]                        over_diff;
  sum_t [CLASSES-1:0]                        free_diff;
  logic [CLASSES-1:0][      CREDIT_BITS-1:0] returned;
  logic [CLASSES-1:0][      CREDIT_BITS-1:0] returned_all;
  logic [CLASSES-1:0][      CREDIT_BITS-1:0] returned_asked;
  logic [CLASSES-1:0][      CREDIT_BITS-1:0] returned_down;
  logic [CLASSES-1:0][      CREDIT_BITS-1:0] adv_total;
  logic [CLASSES-1:0][CREDIT_VALUE_BITS-1:0] sent_value;
  logic [CLASSES-1:0]                        sent_once;
  logic [CLASSES-1:0]                        release_bad;
  logic [CLASSES-1:0]                        overrun_bad;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      sum_t held_ext;
      sum_t delivered_ext;
      sum_t release_ext;
      held_ext = sum_t'(held[c]);
      delivered_ext = sum_t'(rx_delivered[c]);
      release_ext = sum_t'(rx_release[c]);

      // Held count after the delivery and the release
      held_diff[c] = held_ext + delivered_ext - release_ext;
      release_bad[c] = held_diff[c][AVAIL_BITS];

      // A peer overrun saturates the count instead of wrapping it
      if (release_bad[c]) begin
        held_next[c] = '0;
      end else if (held_diff[c][AVAIL_BITS-1]) begin
        held_next[c] = '1;
      end else begin
        held_next[c] = HELD_BITS'(held_diff[c]);
      end

      // Held count above the advertised total after a delivery
      over_diff[c] = held_ext + delivered_ext - release_ext - sum_t'(adv_total[c]) - sum_t'(1);
      overrun_bad[c] = !link_down && rx_delivered[c] != '0 && !release_bad[c] &&
          !over_diff[c][AVAIL_BITS];

      // Returned count: the release, or all that is held when it asks for more
      returned_asked[c] = returned[c] + CREDIT_BITS'(rx_release[c]);
      returned_all[c] = returned[c] + CREDIT_BITS'(held[c]) + CREDIT_BITS'(rx_delivered[c]);

      // Free space while the link is down
      free_diff[c] = sum_t'(adv_credits[c]) - held_ext - delivered_ext + release_ext;
      if (release_bad[c]) begin
        returned_down[c] = adv_credits[c];
      end else if (free_diff[c][AVAIL_BITS]) begin
        returned_down[c] = '0;
      end else begin
        returned_down[c] = CREDIT_BITS'(free_diff[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      if (rst) begin
        held[c] <= '0;
      end else begin
        held[c] <= held_next[c];
      end
    end
  end

  assign held_count = held;

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      if (rst) begin
        adv_total[c] <= adv_credits[c];
        returned[c]  <= adv_credits[c];
      end else if (link_down) begin
        adv_total[c] <= adv_credits[c];
        returned[c]  <= returned_down[c];
      end else begin
        returned[c] <= release_bad[c] ? returned_all[c] : returned_asked[c];
      end
    end
  end

  // ==========================================================================
  // Returns offered to the scheduler
  // ==========================================================================

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLASSES; c++) begin
      if (rst || link_down) begin
        sent_once[c]  <= 1'b0;
        sent_value[c] <= '0;
      end else if (ret.sent[c]) begin
        sent_once[c]  <= 1'b1;
        sent_value[c] <= ret.value[c];
      end
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_return
    assign ret.value[c]   = returned[c][CREDIT_BITS-1:2];
    assign ret.changed[c] = !sent_once[c] || ret.value[c] != sent_value[c];
  end

  assign return_pending = |ret.changed;

  // ==========================================================================
  // Error pulses
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst) begin
      return_error  <= 1'b0;
      release_error <= 1'b0;
      overrun_error <= 1'b0;
    end else begin
      return_error  <= |return_bad;
      release_error <= |release_bad;
      overrun_error <= |overrun_bad;
    end
  end

endmodule
