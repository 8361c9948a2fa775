// ============================================================================
// jj_idle_ctl_chk.sv : Idle handshake assertions
// ============================================================================

module jj_idle_ctl_chk (
    input logic       clk,
    input logic       rst,
    input logic [1:0] mode,
    input logic       drained,
    input logic       hold_new,
    input logic       flit_sent,
    input logic       drop,
    input logic       request_want,
    input logic       ack_want,
    input logic       nak_want,
    input logic       tx_quiet,
    input logic       agree,
    input logic       entry,
    input logic       sleep,
    input logic       datapath_busy
);

  localparam logic [1:0] MODE_ANSWER = 2'd2;
  localparam logic [1:0] MODE_AGREED = 2'd3;
  localparam int unsigned DATAPATH_DRAIN = 8;
  localparam int unsigned QUIET_BITS = $clog2(DATAPATH_DRAIN + 2);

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

  /* verilator lint_off PROCASSINIT */ logic armed_q = 1'b0;  // Checker flag, never synthesized
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    armed_q <= !rst;
  end

  request_after_drain :
  assert property (disable iff (!reset_seen || rst || !armed_q) request_want || ack_want |-> drained && hold_new);

  // A drop withholds every idle message from the arbiter in its own cycle
  no_want_on_drop :
  assert property (disable iff (!reset_seen || rst || !armed_q) drop |-> !request_want && !ack_want && !nak_want);

  no_data_after_drain :
  assert property (disable iff (!reset_seen || rst || !armed_q) drained |-> !flit_sent);

  held_while_agreed :
  assert property (disable iff (!reset_seen || rst || !armed_q) mode == MODE_AGREED |-> hold_new);

  quiet_only_in_entry :
  assert property (disable iff (!reset_seen || rst || !armed_q) tx_quiet |-> mode == MODE_AGREED);

  sleep_from_entry :
  assert property (disable iff (!reset_seen || rst || !armed_q) sleep |-> entry && tx_quiet);

  // IDLE_ACK is wanted while answering from ACTIVE, in the cycle of the
  // registered agreement and in IDLE_ENTRY, and the registered want trails
  // each of them by one cycle
  logic answer_q;
  logic agree_q;
  logic entry_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      answer_q <= 1'b0;
      agree_q  <= 1'b0;
      entry_q  <= 1'b0;
    end else begin
      answer_q <= mode == MODE_ANSWER;
      agree_q  <= agree;
      entry_q  <= entry;
    end
  end

  ack_while_answering :
  assert property (disable iff (!reset_seen || rst || !armed_q) ack_want |-> answer_q || agree_q || entry_q);

  // Cycles since the last datapath activity
  logic [QUIET_BITS-1:0] quiet_q;

  always_ff @(posedge clk) begin
    if (rst || datapath_busy) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  sleep_after_drain :
  assert property (disable iff (!reset_seen || rst || !armed_q) sleep |-> quiet_q >= QUIET_BITS'(DATAPATH_DRAIN));

endmodule

bind jj_idle_ctl jj_idle_ctl_chk u_jj_idle_ctl_chk (
    .clk          (clk),
    .rst          (rst),
    .mode         (mode),
    .drained      (drained),
    .hold_new     (hold_new),
    .flit_sent    (flit_sent),
    .drop         (drop),
    .request_want (request_want),
    .ack_want     (ack_want),
    .nak_want     (nak_want),
    .tx_quiet     (tx_quiet),
    .agree        (agree),
    .entry        (entry),
    .sleep        (sleep),
    .datapath_busy(datapath_busy)
);
