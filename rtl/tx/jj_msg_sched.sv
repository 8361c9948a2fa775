// ============================================================================
// jj_msg_sched.sv : ACK and link message for every wire flit
// ============================================================================

module jj_msg_sched
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input logic clk,
    input logic rst,
    input logic credit_burst,
    input logic switch_arm,

    jj_stamp_if.sched      stamp,
    jj_local_if.sched      rx_local,
    jj_credit_ret_if.sched credit,
    jj_ctl_msg_if.sched    ctl
);

  localparam int unsigned ROTATION = 16;
  localparam int unsigned AGE_BITS = $clog2(ROTATION);
  localparam int unsigned BURST_BITS = $clog2(MAX_CLASSES + 1);
  localparam int unsigned COUNT_BITS = CTL_ARG_BITS;

  typedef enum logic [2:0] {
    KIND_NOP     = 3'd0,
    KIND_CREDIT  = 3'd1,
    KIND_RETRY   = 3'd2,
    KIND_CONTROL = 3'd3,
    KIND_SWITCH  = 3'd4
  } kind_e;

  typedef logic [AGE_BITS-1:0] age_t;
  typedef logic [BURST_BITS-1:0] burst_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  seq_t                 ack_q;
  msg_t                 msg_q;
  kind_e                kind_q;
  logic   [        1:0] class_q;
  count_t               count_q;
  logic                 switch_flit_q;
  logic                 switched_q;
  logic                 retry_used_q;
  age_t   [CLASSES-1:0] age_q;
  burst_t               burst_q;

  logic                 retry_done;
  logic                 control_done;
  logic                 credit_done;
  logic                 counting;
  logic                 count_start;
  logic                 count_end;
  logic                 counted_take;

  seq_t                 retry_offset;
  logic                 retry_covered;
  logic                 retry_ok;
  logic                 retry_drop;
  logic                 control_ok;

  count_t               count_d;
  logic                 switch_flit_d;
  logic                 switched_d;
  logic                 retry_used_d;
  burst_t               burst_d;
  age_t   [CLASSES-1:0] age_d;
  logic   [CLASSES-1:0] changed;
  logic   [        1:0] oldest_class;
  logic   [        1:0] next_oldest_class;
  logic   [        1:0] turn_class;
  logic   [        1:0] changed_class;
  logic                 any_changed;
  logic                 turn_due;
  msg_t                 msg_d;
  kind_e                kind_d;
  logic   [        1:0] class_d;

  // ==========================================================================
  // Header stamped at this take
  // ==========================================================================

  assign counting = count_q != '0;
  assign retry_done = stamp.take && (kind_q == KIND_RETRY);
  assign control_done = stamp.take && (kind_q == KIND_CONTROL);
  assign credit_done = stamp.take && (kind_q == KIND_CREDIT);
  assign counted_take = stamp.take && !counting;

  // ==========================================================================
  // Retry requests
  // ==========================================================================
  // The offset is taken from the ACK loaded beside it, so header and message
  // agree. A selective request at or below that ACK is already delivered and
  // is dropped without a header.

  assign retry_offset = rx_local.req_seq - rx_local.ack - seq_t'(1);
  assign retry_covered = !rx_local.req_go_back && (retry_offset >= seq_t'(1 << RETRY_OFFSET_BITS));
  assign retry_ok = rx_local.req_valid && !retry_done && !retry_covered;
  assign retry_drop = rx_local.req_valid && !retry_done && retry_covered;

  assign rx_local.req_ready = !rst && (retry_done || retry_drop);

  // ==========================================================================
  // Control requests
  // ==========================================================================

  // A repeated IDLE_ACK stays loaded at its take and goes in the next header
  assign control_ok = ctl.req_valid && (!control_done || ctl.req_again);

  assign ctl.req_ready = !rst && control_done;

  // ==========================================================================
  // Width switch countdown
  // ==========================================================================
  // The countdown starts after a take that lane transmit marks as aligned,
  // because that flit starts a training sequence and so does the switch
  // flit 32 flits later. Every header of the countdown consumes one count,
  // including the one that a RETRY replaces. A withdrawn arm abandons the
  // countdown at once, and a change whose switch flit has gone waits for
  // the arm to fall.

  assign count_start = switch_arm && stamp.take && stamp.aligned && !counting && !switch_flit_q &&
      !switched_q;
  assign count_end = switch_arm && stamp.take && (count_q == count_t'(1));

  always_comb begin
    if (!switch_arm) begin
      count_d = '0;
    end else if (counting) begin
      count_d = stamp.take ? count_q - count_t'(1) : count_q;
    end else if (count_start) begin
      count_d = count_t'(SWITCH_COUNT_START);
    end else begin
      count_d = '0;
    end
  end

  always_comb begin
    switch_flit_d = switch_flit_q;
    switched_d    = switched_q;
    if (!switch_arm) begin
      switch_flit_d = 1'b0;
      switched_d    = 1'b0;
    end else if (count_end) begin
      switch_flit_d = 1'b1;
    end else if (stamp.take && switch_flit_q) begin
      switch_flit_d = 1'b0;
      switched_d    = 1'b1;
    end
  end

  assign retry_used_d = (count_d != '0) && (retry_used_q || (retry_done && counting));

  assign stamp.switch_flit = switch_flit_q;

  // Countdown 31 is loaded for the next take from the cycle after the count
  // starts, so a retrain from then on must wait for the switch flit
  assign ctl.countdown = counting || switch_flit_q;

  // ==========================================================================
  // Credit burst after training
  // ==========================================================================
  // The pulse covers the takes after its own cycle. A take in the pulse
  // cycle already carries the message loaded before it.

  always_comb begin
    if (credit_burst) begin
      burst_d = burst_t'(CLASSES);
    end else if (stamp.take && (burst_q != '0)) begin
      burst_d = burst_q - burst_t'(1);
    end else begin
      burst_d = burst_q;
    end
  end

  // ==========================================================================
  // Credit rotation
  // ==========================================================================
  // Age counts headers outside a countdown since the class was last stamped.
  // Ages stay distinct from reset on, so the rotation order is the order of
  // age and at most one class falls due in any header.

  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      if (credit_done && (class_q == 2'(cls))) begin
        age_d[cls] = '0;
      end else if (counted_take) begin
        age_d[cls] = age_q[cls] + age_t'(1);
      end else begin
        age_d[cls] = age_q[cls];
      end
    end
  end

  // Only the oldest class can reach the last age
  always_comb begin
    turn_due = 1'b0;
    for (int cls = 0; cls < CLASSES; cls++) begin
      turn_due = turn_due || (age_d[cls] == age_t'(ROTATION - 1));
    end
  end

  // Oldest two classes, ranked from the registers to keep take off the path
  always_comb begin
    logic [1:0] rank;
    oldest_class      = '0;
    next_oldest_class = '0;
    for (int cls = 0; cls < CLASSES; cls++) begin
      rank = '0;
      for (int other = 0; other < CLASSES; other++) begin
        if (age_q[other] > age_q[cls]) begin
          rank = rank + 2'(1);
        end
      end
      if (rank == 2'(0)) begin
        oldest_class = 2'(cls);
      end
      if (rank == 2'(1)) begin
        next_oldest_class = 2'(cls);
      end
    end
  end

  assign turn_class = (credit_done && (class_q == oldest_class)) ? next_oldest_class : oldest_class;

  // The class just stamped has changed only if its value moved since then,
  // because the manager records the stamped value one cycle later
  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      if (credit_done && (class_q == 2'(cls))) begin
        changed[cls] = credit.value[cls] != msg_arg8(msg_q);
      end else begin
        changed[cls] = credit.changed[cls];
      end
    end
  end

  // Lowest changed class
  always_comb begin
    changed_class = '0;
    for (int cls = CLASSES - 1; cls >= 0; cls--) begin
      if (changed[cls]) begin
        changed_class = 2'(cls);
      end
    end
  end

  assign any_changed = changed != '0;

  // ==========================================================================
  // Next message
  // ==========================================================================

  always_comb begin
    class_d = turn_class;
    if (count_d != '0) begin
      if (retry_ok && !retry_used_d) begin
        kind_d = KIND_RETRY;
      end else begin
        kind_d = KIND_SWITCH;
      end
    end else if (turn_due || (burst_d != '0)) begin
      kind_d = KIND_CREDIT;
    end else if (retry_ok) begin
      kind_d = KIND_RETRY;
    end else if (control_ok) begin
      kind_d = KIND_CONTROL;
    end else begin
      kind_d = KIND_CREDIT;
      if (any_changed) begin
        class_d = changed_class;
      end
    end
  end

  always_comb begin
    case (kind_d)
      KIND_SWITCH: msg_d = msg_control(CTL_WIDTH_SWITCH, count_d);
      KIND_RETRY:
      msg_d = msg_retry(rx_local.req_go_back,
                        rx_local.req_go_back ? 8'd0 : retry_offset[RETRY_OFFSET_BITS-1:0]);
      KIND_CONTROL: msg_d = msg_control(ctl.req_type, ctl.req_arg);
      default: msg_d = msg_credit(class_d, credit.value[class_d]);
    endcase
  end

  // ==========================================================================
  // Stamp registers
  // ==========================================================================
  // Reset ages are set as if class CLASSES-1 had been stamped last, so they
  // start distinct.

  always_ff @(posedge clk) begin
    if (rst) begin
      ack_q         <= '0;
      msg_q         <= MSG_NOP;
      kind_q        <= KIND_NOP;
      class_q       <= '0;
      count_q       <= '0;
      switch_flit_q <= 1'b0;
      switched_q    <= 1'b0;
      retry_used_q  <= 1'b0;
      burst_q       <= '0;
      for (int cls = 0; cls < CLASSES; cls++) begin
        age_q[cls] <= age_t'(CLASSES - 1 - cls);
      end
    end else begin
      ack_q         <= rx_local.ack;
      msg_q         <= msg_d;
      kind_q        <= kind_d;
      class_q       <= class_d;
      count_q       <= count_d;
      switch_flit_q <= switch_flit_d;
      switched_q    <= switched_d;
      retry_used_q  <= retry_used_d;
      burst_q       <= burst_d;
      age_q         <= age_d;
    end
  end

  assign stamp.ack = ack_q;
  assign stamp.msg = msg_q;

  // Data and null flits are stamped alike
  logic unused_stamp_data;
  assign unused_stamp_data = stamp.data;

  // A CREDIT counts as sent only if the value has not moved since it was
  // loaded, because the manager records value[class] as the one stamped
  always_comb begin
    credit.sent = '0;
    for (int cls = 0; cls < CLASSES; cls++) begin
      credit.sent[cls] = !rst && credit_done && (class_q == 2'(cls)) &&
          (credit.value[cls] == msg_arg8(msg_q));
    end
  end

endmodule
