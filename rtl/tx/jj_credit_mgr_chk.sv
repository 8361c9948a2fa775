// ============================================================================
// jj_credit_mgr_chk.sv : Credit bound and grant assertions
// ============================================================================

module jj_credit_mgr_chk
  import jj_pkg::*;
#(
    parameter int unsigned CLASSES = 4
) (
    input logic                                clk,
    input logic                                rst,
    input logic                                link_down,
    input logic [CLASSES-1:0][CREDIT_BITS-1:0] avail,
    input logic [CLASSES-1:0][            8:0] consume,
    input logic [CLASSES-1:0]                  heard,
    input logic [CLASSES-1:0][  CREDIT_BITS:0] held,
    input logic [CLASSES-1:0][CREDIT_BITS-1:0] adv_total,
    input logic [CLASSES-1:0][            8:0] delivered,
    input logic [CLASSES-1:0][            6:0] release_in,
    input logic                                release_error,
    input logic [CLASSES-1:0][CREDIT_BITS-1:0] returned,
    input logic                                overrun_error,
    input logic                                peer_valid,
    input msg_t                                peer_msg
);

  default clocking @(posedge clk);
  endclocking

  // Armed by the first reset, because flops start from random values
  /* verilator lint_off PROCASSINIT */ logic reset_seen = 1'b0;  // Checker flag, never synthesized
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (rst) begin
      reset_seen <= 1'b1;
    end
  end

  // An overrun by the peer is reported, and the bound is not checked until
  // the transaction layer has drained below the total again
  logic overrun_seen;
  logic held_in_bound;

  always_comb begin
    held_in_bound = 1'b1;
    for (int c = 0; c < CLASSES; c++) begin
      if (held[c] > 11'(adv_total[c])) begin
        held_in_bound = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      overrun_seen <= 1'b0;
    end else if (overrun_error) begin
      overrun_seen <= 1'b1;
    end else if (held_in_bound) begin
      overrun_seen <= 1'b0;
    end
  end

  // Release granted: what was asked, or all that is held plus the delivery
  logic [CLASSES-1:0][11:0] release_ok;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      if (12'(release_in[c]) > 12'(held[c]) + 12'(delivered[c])) begin
        release_ok[c] = 12'(held[c]) + 12'(delivered[c]);
      end else begin
        release_ok[c] = 12'(release_in[c]);
      end
    end
  end

  // Limit and consumed count of the transmitter, cumulative and wrapping,
  // kept from the CREDIT messages as the Interface Specification, section
  // 4.4, defines them
  typedef logic [15:0] count_t;

  count_t [CLASSES-1:0]      limit;
  count_t [CLASSES-1:0]      consumed;
  logic   [CLASSES-1:0][7:0] last_value;
  logic   [CLASSES-1:0]      granted;

  for (genvar c = 0; c < CLASSES; c++) begin : g_limit
    logic   credit_in;
    count_t return_add;

    assign credit_in = peer_valid && !link_down && msg_is_credit(
        peer_msg
    ) && msg_credit_class(
        peer_msg
    ) == 2'(c);
    assign return_add = count_t'(8'(msg_arg8(peer_msg) - last_value[c])) << 2;

    always_ff @(posedge clk) begin
      if (rst || link_down) begin
        limit[c]      <= '0;
        consumed[c]   <= '0;
        last_value[c] <= '0;
        granted[c]    <= 1'b0;
      end else begin
        consumed[c] <= consumed[c] + count_t'(consume[c]);
        if (credit_in) begin
          last_value[c] <= msg_arg8(peer_msg);
          granted[c]    <= 1'b1;
          if (!granted[c]) begin
            limit[c] <= count_t'(msg_arg8(peer_msg)) << 2;
          end else if (limit[c] - consumed[c] - count_t'(consume[c]) + return_add <=
                       count_t'(CREDITS_MAX)) begin
            limit[c] <= limit[c] + return_add;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    // Transmit credits
    avail_is_limit_less_consumed :
    assert property (disable iff (!reset_seen || rst)
        avail[c] == CREDIT_BITS'(limit[c] - consumed[c]));

    consumed_within_limit :
    assert property (disable iff (!reset_seen || rst)
        limit[c] - consumed[c] <= count_t'(CREDITS_MAX));

    consume_covered :
    assert property (disable iff (!reset_seen || rst) 10'(consume[c]) <= avail[c]);

    avail_bound :
    assert property (disable iff (!reset_seen || rst) avail[c] <= 10'(CREDITS_MAX));

    no_credit_before_grant :
    assert property (disable iff (!reset_seen || rst) !heard[c] |-> avail[c] == '0);

    consume_after_grant :
    assert property (disable iff (!reset_seen || rst) consume[c] != '0 |-> heard[c]);

    // Outside a link-down, credits fall only by what was consumed
    avail_falls_by_consume :
    assert property (disable iff (!reset_seen || rst || link_down) ##1 !$past(
        link_down
    ) |-> 11'(avail[c]) + 11'($past(
        consume[c]
    )) >= 11'($past(
        avail[c]
    )));

    // Receive credits
    held_bound :
    assert property (disable iff (!reset_seen || rst || link_down || overrun_error || overrun_seen)
        held[c] <= 11'(adv_total[c]));

    // A release above the held count plus the delivery of its cycle is an
    // error, and the held count follows both
    release_cut_is_error :
    assert property (disable iff (!reset_seen || rst) release_ok[c] != 12'(release_in[c]) |=> release_error);

    held_follows :
    assert property (disable iff (!reset_seen || rst) 12'(held[c]) + 12'(delivered[c]) < 12'(2048) |=>
        12'(held[c]) == $past(
        12'(held[c]) + 12'(delivered[c]) - 12'(release_ok[c])
    ));

    returned_follows_release :
    assert property (disable iff (!reset_seen || rst || link_down) ##1 !$past(
        link_down
    ) |-> returned[c] == $past(
        returned[c]
    ) + 10'($past(
        release_ok[c]
    )));
  end

endmodule

bind jj_credit_mgr jj_credit_mgr_chk #(
    .CLASSES(CLASSES)
) u_jj_credit_mgr_chk (
    .clk          (clk),
    .rst          (rst),
    .link_down    (link_down),
    .avail        (credit.avail),
    .consume      (credit.consume),
    .heard        (heard),
    .held         (held),
    .adv_total    (adv_total),
    .delivered    (rx_delivered),
    .release_in   (rx_release),
    .release_error(release_error),
    .returned     (returned),
    .overrun_error(overrun_error),
    .peer_valid   (peer.valid),
    .peer_msg     (peer.hdr.msg)
);
