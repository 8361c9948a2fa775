// ============================================================================
// credit_mgr_prove.sv : Credit counters against the specified rules
// ============================================================================

module credit_mgr_prove
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 2
) (
    input logic                                clk,
    input logic                                rst,
    input logic                                link_down,
    input logic [CLASSES-1:0][CREDIT_BITS-1:0] adv_credits,
    input logic [CLASSES-1:0][            8:0] consume,
    input logic                                peer_valid,
    input hdr_t                                peer_hdr,
    input logic [CLASSES-1:0][            8:0] rx_delivered,
    input logic [CLASSES-1:0][            6:0] rx_release,
    input logic [CLASSES-1:0]                  ret_sent
);

  localparam int unsigned COUNT_BITS = 16;

  typedef logic [COUNT_BITS-1:0] count_t;

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  jj_credit_if #(.CLASSES(CLASSES)) credit ();
  jj_credit_ret_if #(.CLASSES(CLASSES)) ret ();
  jj_peer_if peer ();

  logic [CLASSES-1:0][CREDIT_BITS:0] held_count;

  assign credit.consume = consume;
  assign ret.sent       = ret_sent;
  assign peer.valid     = peer_valid;
  assign peer.hdr       = peer_hdr;

  jj_credit_mgr #(
      .CLASSES(CLASSES)
  ) u_credit_mgr (
      .clk           (clk),
      .rst           (rst),
      .link_down     (link_down),
      .adv_credits   (adv_credits),
      .credit        (credit),
      .ret           (ret),
      .peer          (peer),
      .rx_delivered  (rx_delivered),
      .rx_release    (rx_release),
      .held_count    (held_count),
      .peer_heard    (),
      .return_pending(),
      .return_error  (),
      .release_error (),
      .overrun_error ()
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The packer consumes only what is available, which its own checker
  // asserts. Advertised totals stay in the specified range.

  always_comb begin
    if (!started) begin
      assume (rst);
    end
    for (int c = 0; c < CLASSES; c++) begin
      assume (10'(consume[c]) <= credit.avail[c]);
      assume (adv_credits[c] <= CREDIT_BITS'(CREDITS_MAX));
    end
  end

  // ==========================================================================
  // Reference counters
  // ==========================================================================
  // Limit, consumed, held and returned counts are cumulative and wrap at
  // COUNT_BITS, as in the Interface Specification, section 4.4.

  count_t [CLASSES-1:0]      limit;
  count_t [CLASSES-1:0]      consumed;
  count_t [CLASSES-1:0]      held;
  count_t [CLASSES-1:0]      returned;
  logic   [CLASSES-1:0][7:0] last_value;
  logic   [CLASSES-1:0]      heard;

  count_t [CLASSES-1:0]      available;
  count_t [CLASSES-1:0]      release_ok;
  count_t [CLASSES-1:0]      held_after;
  count_t [CLASSES-1:0]      return_add;
  logic   [CLASSES-1:0]      credit_in;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      available[c] = limit[c] - consumed[c];
      credit_in[c] = peer_valid && !link_down && msg_is_credit(peer_hdr.msg) &&
          msg_credit_class(peer_hdr.msg) == 2'(c);
      return_add[c] = count_t'(8'(msg_arg8(peer_hdr.msg) - last_value[c])) << 2;

      // A release above held plus delivery frees only that sum
      if (count_t'(rx_release[c]) > held[c] + count_t'(rx_delivered[c])) begin
        release_ok[c] = held[c] + count_t'(rx_delivered[c]);
      end else begin
        release_ok[c] = count_t'(rx_release[c]);
      end
      held_after[c] = held[c] + count_t'(rx_delivered[c]) - release_ok[c];
      if (held_after[c] > count_t'(2 ** (CREDIT_BITS + 1) - 1)) begin
        held_after[c] = count_t'(2 ** (CREDIT_BITS + 1) - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLASSES; c++) begin

      // Transmit
      if (rst || link_down) begin
        limit[c]      <= '0;
        consumed[c]   <= '0;
        last_value[c] <= '0;
        heard[c]      <= 1'b0;
      end else begin
        consumed[c] <= consumed[c] + count_t'(consume[c]);
        if (credit_in[c]) begin
          last_value[c] <= msg_arg8(peer_hdr.msg);
          heard[c]      <= 1'b1;
          if (!heard[c]) begin
            limit[c] <= count_t'(msg_arg8(peer_hdr.msg)) << 2;
          end else if (available[c] - count_t'(consume[c]) + return_add[c] <=
                       count_t'(CREDITS_MAX)) begin
            limit[c] <= limit[c] + return_add[c];
          end
        end
      end

      // Receive
      if (rst) begin
        held[c]     <= '0;
        returned[c] <= count_t'(adv_credits[c]);
      end else if (link_down) begin
        held[c] <= held_after[c];
        if (held_after[c] > count_t'(adv_credits[c])) begin
          returned[c] <= '0;
        end else begin
          returned[c] <= count_t'(adv_credits[c]) - held_after[c];
        end
      end else begin
        held[c]     <= held_after[c];
        returned[c] <= returned[c] + release_ok[c];
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    always_comb begin
      if (started && !rst) begin
        avail_is_limit_less_consumed : assert (credit.avail[c] == CREDIT_BITS'(available[c]));
        consumed_within_limit : assert (available[c] <= count_t'(CREDITS_MAX));
        no_credit_before_grant : assert (heard[c] || credit.avail[c] == '0);
        held_follows : assert (held_count[c] == (CREDIT_BITS + 1)'(held[c]));
        return_value_follows : assert (ret.value[c] == 8'(returned[c] >> 2));

        // Strengthening for induction
        grant_state_follows :
        assert (u_credit_mgr.heard[c] == heard[c] && u_credit_mgr.seen[c] == last_value[c]);
        counts_zero_before_grant : assert (heard[c] || (limit[c] == '0 && consumed[c] == '0));
        returned_follows : assert (u_credit_mgr.returned[c] == CREDIT_BITS'(returned[c]));
      end
    end
  end

endmodule
