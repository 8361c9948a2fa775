// ============================================================================
// m61_miter.sv : Width control against mutant M61 from reset
// ============================================================================

module m61_miter
  import jj_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic                         clk,
    input logic                         rst,
    input logic                         auto_width,
    input logic   [WIDTH_CODE_BITS-1:0] sw_width,
    input logic   [                7:0] width_up,
    input logic   [                7:0] width_down,
    input logic   [               15:0] retry_timeout,
    input logic   [               19:0] train_timeout,
    input logic                         start_ok,
    input logic                         tx_keep,
    input logic                         rx_keep,
    input logic                         train_fresh,
    input logic                         flit_sent,
    input logic                         peer_valid,
    input msg_t                         peer_msg,
    input logic                         tx_switch,
    input seq_t                         tx_switch_seq,
    input logic   [          LANES-1:0] tx_trained,
    input width_e                       rx_width,
    input logic                         rx_switch_placed,
    input logic                         rx_switch,
    input logic                         rx_switch_seq_valid,
    input seq_t                         rx_switch_seq,
    input logic   [          LANES-1:0] rx_aligned,
    input logic                         request_done,
    input logic                         grant_done
);

  localparam int unsigned OUT_BITS = 3 * WIDTH_CODE_BITS + 2 * LANES + 2 * CTL_ARG_BITS + 2 * SEQ_BITS + 9;

  logic [OUT_BITS-1:0] clean_out;
  logic [OUT_BITS-1:0] mutant_out;
  logic                started = 1'b0;
  logic                rst_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    rst_q   <= rst;
  end

  // ==========================================================================
  // Both copies
  // ==========================================================================

  jj_width_ctl #(
      .LANES(LANES)
  ) u_clean (
      .clk                (clk),
      .rst                (rst),
      .auto_width         (auto_width),
      .sw_width           (sw_width),
      .width_up           (width_up),
      .width_down         (width_down),
      .retry_timeout      (retry_timeout),
      .train_timeout      (train_timeout),
      .start_ok           (start_ok),
      .tx_keep            (tx_keep),
      .rx_keep            (rx_keep),
      .train_fresh        (train_fresh),
      .flit_sent          (flit_sent),
      .peer_valid         (peer_valid),
      .peer_msg           (peer_msg),
      .tx_width           (clean_out[0+:WIDTH_CODE_BITS]),
      .tx_width_next      (clean_out[WIDTH_CODE_BITS+:WIDTH_CODE_BITS]),
      .tx_switch_arm      (clean_out[OUT_BITS-1]),
      .tx_switch          (tx_switch),
      .tx_switch_seq      (tx_switch_seq),
      .tx_trained         (tx_trained),
      .tx_returning       (clean_out[3*WIDTH_CODE_BITS+:LANES]),
      .rx_width           (rx_width),
      .rx_width_next      (clean_out[2*WIDTH_CODE_BITS+:WIDTH_CODE_BITS]),
      .rx_switch_arm      (clean_out[OUT_BITS-2]),
      .rx_switch_placed   (rx_switch_placed),
      .rx_switch          (rx_switch),
      .rx_switch_seq_valid(rx_switch_seq_valid),
      .rx_switch_seq      (rx_switch_seq),
      .rx_aligned         (rx_aligned),
      .rx_returning       (clean_out[3*WIDTH_CODE_BITS+LANES+:LANES]),
      .request_want       (clean_out[OUT_BITS-3]),
      .request_arg        (clean_out[3*WIDTH_CODE_BITS+2*LANES+:CTL_ARG_BITS]),
      .request_done       (request_done),
      .grant_want         (clean_out[OUT_BITS-4]),
      .grant_arg          (clean_out[3*WIDTH_CODE_BITS+2*LANES+CTL_ARG_BITS+:CTL_ARG_BITS]),
      .grant_done         (grant_done),
      .tx_busy            (clean_out[OUT_BITS-5]),
      .tx_starting        (clean_out[OUT_BITS-6]),
      .rx_busy            (clean_out[OUT_BITS-7]),
      .tx_switch_seq_q    (clean_out[3*WIDTH_CODE_BITS+2*LANES+2*CTL_ARG_BITS+:SEQ_BITS]),
      .rx_switch_seq_q    (clean_out[3*WIDTH_CODE_BITS+2*LANES+2*CTL_ARG_BITS+SEQ_BITS+:SEQ_BITS]),
      .change_event       (clean_out[OUT_BITS-8]),
      .fail_event         (clean_out[OUT_BITS-9])
  );

  jj_width_ctl_mutant #(
      .LANES(LANES)
  ) u_mutant (
      .clk                (clk),
      .rst                (rst),
      .auto_width         (auto_width),
      .sw_width           (sw_width),
      .width_up           (width_up),
      .width_down         (width_down),
      .retry_timeout      (retry_timeout),
      .train_timeout      (train_timeout),
      .start_ok           (start_ok),
      .tx_keep            (tx_keep),
      .rx_keep            (rx_keep),
      .train_fresh        (train_fresh),
      .flit_sent          (flit_sent),
      .peer_valid         (peer_valid),
      .peer_msg           (peer_msg),
      .tx_width           (mutant_out[0+:WIDTH_CODE_BITS]),
      .tx_width_next      (mutant_out[WIDTH_CODE_BITS+:WIDTH_CODE_BITS]),
      .tx_switch_arm      (mutant_out[OUT_BITS-1]),
      .tx_switch          (tx_switch),
      .tx_switch_seq      (tx_switch_seq),
      .tx_trained         (tx_trained),
      .tx_returning       (mutant_out[3*WIDTH_CODE_BITS+:LANES]),
      .rx_width           (rx_width),
      .rx_width_next      (mutant_out[2*WIDTH_CODE_BITS+:WIDTH_CODE_BITS]),
      .rx_switch_arm      (mutant_out[OUT_BITS-2]),
      .rx_switch_placed   (rx_switch_placed),
      .rx_switch          (rx_switch),
      .rx_switch_seq_valid(rx_switch_seq_valid),
      .rx_switch_seq      (rx_switch_seq),
      .rx_aligned         (rx_aligned),
      .rx_returning       (mutant_out[3*WIDTH_CODE_BITS+LANES+:LANES]),
      .request_want       (mutant_out[OUT_BITS-3]),
      .request_arg        (mutant_out[3*WIDTH_CODE_BITS+2*LANES+:CTL_ARG_BITS]),
      .request_done       (request_done),
      .grant_want         (mutant_out[OUT_BITS-4]),
      .grant_arg          (mutant_out[3*WIDTH_CODE_BITS+2*LANES+CTL_ARG_BITS+:CTL_ARG_BITS]),
      .grant_done         (grant_done),
      .tx_busy            (mutant_out[OUT_BITS-5]),
      .tx_starting        (mutant_out[OUT_BITS-6]),
      .rx_busy            (mutant_out[OUT_BITS-7]),
      .tx_switch_seq_q    (mutant_out[3*WIDTH_CODE_BITS+2*LANES+2*CTL_ARG_BITS+:SEQ_BITS]),
      .rx_switch_seq_q    (mutant_out[3*WIDTH_CODE_BITS+2*LANES+2*CTL_ARG_BITS+SEQ_BITS+:SEQ_BITS]),
      .change_event       (mutant_out[OUT_BITS-8]),
      .fail_event         (mutant_out[OUT_BITS-9])
  );

  // ==========================================================================
  // Environment and comparison
  // ==========================================================================
  // The power manager gives start_ok = 0 in every cycle after a reset cycle,
  // because its link state resets to DISABLED (proved in m61_context.sv).
  // The first reset cycle is left out of the comparison, because each copy
  // starts from its own arbitrary state.

  always_comb begin
    if (!started) begin
      assume (rst);
    end
    if (rst_q) begin
      assume (!start_ok);
    end
    if (started) begin
      assert (clean_out == mutant_out);
    end
  end

  // ==========================================================================
  // Register pairs
  // ==========================================================================
  // Every register of the two copies is equal after the first reset cycle,
  // except start_q after a reset cycle. These make the comparison inductive.

  always_comb begin
    if (started) begin
      assert (u_clean.window == u_mutant.window);
      assert (u_clean.load == u_mutant.load);
      assert (u_clean.load_q == u_mutant.load_q);
      assert (u_clean.decide == u_mutant.decide);
      assert (u_clean.auto_target == u_mutant.auto_target);
      assert (u_clean.failed == u_mutant.failed);
      assert (u_clean.failed_width == u_mutant.failed_width);
      assert (u_clean.tx_state == u_mutant.tx_state);
      assert (u_clean.tx_width == u_mutant.tx_width);
      assert (u_clean.tx_new == u_mutant.tx_new);
      assert (u_clean.tx_returning == u_mutant.tx_returning);
      assert (u_clean.request_want_q == u_mutant.request_want_q);
      assert (u_clean.request_timer == u_mutant.request_timer);
      assert (u_clean.grant_timer == u_mutant.grant_timer);
      assert (u_clean.requested == u_mutant.requested);
      assert (u_clean.rx_state == u_mutant.rx_state);
      assert (u_clean.rx_new == u_mutant.rx_new);
      assert (u_clean.rx_returning == u_mutant.rx_returning);
      assert (u_clean.rx_timer == u_mutant.rx_timer);
      assert (u_clean.grant_want_q == u_mutant.grant_want_q);
      assert (u_clean.tx_switch_seq_q == u_mutant.tx_switch_seq_q);
      assert (u_clean.rx_switch_seq_q == u_mutant.rx_switch_seq_q);
    end
    if (started && !rst_q) begin
      assert (u_clean.start_q == u_mutant.start_q);
    end
    if (started && rst_q) begin
      assert (!u_clean.start_q);
    end
  end

endmodule
