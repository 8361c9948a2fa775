// ============================================================================
// sleep_gate_prove.sv : Sleep decision against datapath activity
// ============================================================================

module sleep_gate_prove
  import jj_pkg::*;
(
    input logic        clk,
    input logic        rst,
    input logic        idle_en,
    input logic [19:0] idle_time,
    input logic [15:0] retry_timeout,
    input logic        active,
    input logic        entry,
    input logic        sleeping,
    input logic        waking,
    input logic        drop,
    input logic        lanes_stopped,
    input logic        far_quiet,
    input logic        replay_empty,
    input logic        rx_busy,
    input logic        tx_tvalid,
    input logic        packer_busy,
    input logic        tx_wake,
    input logic        return_pending,
    input logic        width_busy,
    input logic        retrain_req,
    input logic        phy_wake_det,
    input logic        wire_flit,
    input logic        flit_sent,
    input logic        datapath_busy,
    input seq_t        rx_ack,
    input logic        peer_valid,
    input logic        peer_data,
    input seq_t        peer_seq,
    input msg_t        peer_msg,
    input logic        request_done,
    input logic        ack_done,
    input logic        nak_done
);

  // The drain count of the idle control
  localparam int unsigned DATAPATH_DRAIN = 8;
  localparam int unsigned QUIET_BITS = $clog2(DATAPATH_DRAIN + 2);

  // ==========================================================================
  // Idle control
  // ==========================================================================
  // The link state inputs are free, so every order of the power manager's
  // states is covered.

  logic sleep;

  jj_idle_ctl u_idle_ctl (
      .clk           (clk),
      .rst           (rst),
      .idle_en       (idle_en),
      .idle_time     (idle_time),
      .retry_timeout (retry_timeout),
      .active        (active),
      .entry         (entry),
      .sleeping      (sleeping),
      .waking        (waking),
      .drop          (drop),
      .lanes_stopped (lanes_stopped),
      .far_quiet     (far_quiet),
      .replay_empty  (replay_empty),
      .rx_busy       (rx_busy),
      .tx_tvalid     (tx_tvalid),
      .packer_busy   (packer_busy),
      .tx_wake       (tx_wake),
      .return_pending(return_pending),
      .width_busy    (width_busy),
      .retrain_req   (retrain_req),
      .phy_wake_det  (phy_wake_det),
      .wire_flit     (wire_flit),
      .flit_sent     (flit_sent),
      .datapath_busy (datapath_busy),
      .rx_ack        (rx_ack),
      .peer_valid    (peer_valid),
      .peer_data     (peer_data),
      .peer_seq      (peer_seq),
      .peer_msg      (peer_msg),
      .request_want  (),
      .request_done  (request_done),
      .ack_want      (),
      .ack_done      (ack_done),
      .nak_want      (),
      .nak_done      (nak_done),
      .agree         (),
      .tx_quiet      (),
      .rx_quiet      (),
      .sleep         (sleep),
      .wake          (),
      .wake_own      (),
      .wake_ready    (),
      .hold_new      ()
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The power manager enters SLEEP on this decision, raises datapath_sleep
  // in the next cycle, and the top-level datapath gate closes one cycle
  // later. The decision must follow DATAPATH_DRAIN cycles without datapath
  // activity, which cover the longest run from a busy signal to the last
  // register that it loads.

  logic [QUIET_BITS-1:0] quiet_q;

  always_ff @(posedge clk) begin
    if (rst || datapath_busy) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  always_comb begin
    if (started && !rst && sleep) begin
      sleep_after_drain : assert (quiet_q >= QUIET_BITS'(DATAPATH_DRAIN));
    end
  end

endmodule
