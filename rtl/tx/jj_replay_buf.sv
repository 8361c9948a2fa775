// ============================================================================
// jj_replay_buf.sv : Replay buffer banks and retry controller
// ============================================================================

module jj_replay_buf
  import jj_pkg::*;
#(
    parameter  int unsigned DEPTH    = 256,
    localparam int unsigned BANKS    = DEPTH / BANK_ROWS,
    localparam int unsigned ROW_BITS = $clog2(BANK_ROWS)
) (
    input logic clk,
    input logic rst,

    // Link state
    input logic        link_down,
    input logic        retrain,
    input depth_code_e peer_depth,
    input logic        hold_new,
    input logic        sleep_all,

    // Peer headers and flit builder
    jj_peer_if.dst      peer,
    jj_replay_if.buffer replay,

    // Bank enables, one cycle late for the activity counters
    output logic [BANKS-1:0] bank_en,

    // Status and events
    output seq_t next_seq,
    output seq_t oldest_seq,
    output logic window_full,
    output logic empty,
    output logic go_back_event,
    output logic protocol_event
);

  localparam int unsigned BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1;

  logic     [    BANKS-1:0]               bank_access;
  logic     [    BANKS-1:0]               bank_we;
  logic     [    BANKS-1:0]               bank_sleep;
  logic     [    BANKS-1:0][ROW_BITS-1:0] bank_addr;
  payload_t                               bank_rdata  [BANKS];
  logic     [BANK_BITS-1:0]               rep_bank;
  logic                                   ctrl_new_ok;

  // ==========================================================================
  // Control
  // ==========================================================================

  jj_retry_ctrl #(
      .DEPTH(DEPTH)
  ) u_retry_ctrl (
      .clk           (clk),
      .rst           (rst),
      .link_down     (link_down),
      .retrain       (retrain),
      .peer_depth    (peer_depth),
      .sleep_all     (sleep_all),
      .peer_valid    (peer.valid),
      .peer_ack      (peer.hdr.ack),
      .peer_msg      (peer.hdr.msg),
      .new_ok        (ctrl_new_ok),
      .new_seq       (replay.new_seq),
      .new_take      (replay.new_take),
      .rep_valid     (replay.rep_valid),
      .rep_seq       (replay.rep_seq),
      .rep_take      (replay.rep_take),
      .bank_en       (bank_access),
      .bank_we       (bank_we),
      .bank_addr     (bank_addr),
      .bank_sleep    (bank_sleep),
      .next_seq      (next_seq),
      .oldest_seq    (oldest_seq),
      .window_full   (window_full),
      .empty         (empty),
      .go_back_event (go_back_event),
      .protocol_event(protocol_event)
  );

  // New flits wait while the power manager holds them for idle
  assign replay.new_ok = ctrl_new_ok && !hold_new;

  // ==========================================================================
  // Banks
  // ==========================================================================

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    jj_sram_sp #(
        .WORDS(BANK_ROWS),
        .WIDTH(PAYLOAD_BITS)
    ) u_sram (
        .clk  (clk),
        .en   (bank_access[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(replay.new_payload),
        .rdata(bank_rdata[b]),
        .sleep(bank_sleep[b])
    );
  end

  // The macro enables come from the new-flit take in the same cycle, so
  // only a registered copy leaves the unit.
  always_ff @(posedge clk) begin
    if (rst) begin
      bank_en <= '0;
    end else begin
      bank_en <= bank_access;
    end
  end

  // ==========================================================================
  // Replay payload
  // ==========================================================================
  // The offered payload is the read port of its bank, held there because
  // the controller keeps that bank idle and awake until the take.

  assign rep_bank = BANK_BITS'((replay.rep_seq >> ROW_BITS) & seq_t'(BANKS - 1));
  assign replay.rep_payload = bank_rdata[rep_bank];

endmodule
