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
    input logic                         sequence_end,
    input logic                         tx_lanes_off,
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

  logic started = 1'b0;
  logic rst_q;

  // Compared below, so left out of pairs.svh
  localparam string UNPAIRED = "start_q";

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
      .sequence_end       (sequence_end),
      .tx_lanes_off       (tx_lanes_off),
      .flit_sent          (flit_sent),
      .peer_valid         (peer_valid),
      .peer_msg           (peer_msg),
      .tx_width           (),
      .tx_width_next      (),
      .tx_switch_arm      (),
      .tx_switch          (tx_switch),
      .tx_switch_seq      (tx_switch_seq),
      .tx_trained         (tx_trained),
      .tx_returning       (),
      .rx_width           (rx_width),
      .rx_width_next      (),
      .rx_switch_arm      (),
      .rx_switch_placed   (rx_switch_placed),
      .rx_switch          (rx_switch),
      .rx_switch_seq_valid(rx_switch_seq_valid),
      .rx_switch_seq      (rx_switch_seq),
      .rx_aligned         (rx_aligned),
      .rx_returning       (),
      .request_want       (),
      .request_arg        (),
      .request_done       (request_done),
      .grant_want         (),
      .grant_arg          (),
      .grant_done         (grant_done),
      .tx_busy            (),
      .tx_starting        (),
      .rx_busy            (),
      .tx_switch_seq_q    (),
      .rx_switch_seq_q    (),
      .change_event       (),
      .fail_event         ()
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
      .sequence_end       (sequence_end),
      .tx_lanes_off       (tx_lanes_off),
      .flit_sent          (flit_sent),
      .peer_valid         (peer_valid),
      .peer_msg           (peer_msg),
      .tx_width           (),
      .tx_width_next      (),
      .tx_switch_arm      (),
      .tx_switch          (tx_switch),
      .tx_switch_seq      (tx_switch_seq),
      .tx_trained         (tx_trained),
      .tx_returning       (),
      .rx_width           (rx_width),
      .rx_width_next      (),
      .rx_switch_arm      (),
      .rx_switch_placed   (rx_switch_placed),
      .rx_switch          (rx_switch),
      .rx_switch_seq_valid(rx_switch_seq_valid),
      .rx_switch_seq      (rx_switch_seq),
      .rx_aligned         (rx_aligned),
      .rx_returning       (),
      .request_want       (),
      .request_arg        (),
      .request_done       (request_done),
      .grant_want         (),
      .grant_arg          (),
      .grant_done         (grant_done),
      .tx_busy            (),
      .tx_starting        (),
      .rx_busy            (),
      .tx_switch_seq_q    (),
      .rx_switch_seq_q    (),
      .change_event       (),
      .fail_event         ()
  );

  // ==========================================================================
  // Environment and comparison
  // ==========================================================================
  // The power manager gives start_ok = 0 in every cycle after a reset cycle,
  // because its link state resets to DISABLED (proved in m61_context.sv).
  // The first reset cycle is left out of the comparison, because each copy
  // starts from its own arbitrary state. start_q is compared except after a
  // reset cycle, where the mutant copy keeps its old value.

  always_comb begin
    if (!started) begin
      assume (rst);
    end
    if (rst_q) begin
      assume (!start_ok);
    end
    if (started && !rst_q) begin
      assert (u_clean.start_q == u_mutant.start_q);
    end
    if (started && rst_q) begin
      assert (!u_clean.start_q);
    end
  end

  `include "pairs.svh"

endmodule
