// ============================================================================
// jj_apb_cdc_chk.sv : APB handshake and crossing assertions
// ============================================================================

module jj_apb_cdc_chk (
    input logic apb_clk,
    input logic apb_rst,
    input logic core_rst_apb,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic req,
    input logic ack_apb,
    input logic clk,
    input logic rst,
    input logic acc_valid,
    input logic ack
);

  // Each side is armed by its first reset, because flops start from random
  // values
  /* verilator lint_off PROCASSINIT */logic apb_reset_seen = 1'b0;  // Checker flag, never synthesized
  /* verilator lint_off PROCASSINIT */logic core_reset_seen = 1'b0;  // Checker flag, never synthesized
  /* verilator lint_off PROCASSINIT */logic apb_armed_q = 1'b0;  // Checker flag, never synthesized
  /* verilator lint_off PROCASSINIT */logic core_armed_q = 1'b0;  // Checker flag, never synthesized
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge apb_clk) begin
    if (apb_rst) begin
      apb_reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      core_reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge apb_clk) begin
    apb_armed_q <= apb_reset_seen && !apb_rst;
  end

  always_ff @(posedge clk) begin
    core_armed_q <= core_reset_seen && !rst;
  end

  // ==========================================================================
  // APB side
  // ==========================================================================

  ready_in_access :
  assert property (@(posedge apb_clk) disable iff (apb_rst || !apb_armed_q) pready |-> psel && penable);

  ready_one_cycle :
  assert property (@(posedge apb_clk) disable iff (apb_rst || !apb_armed_q) pready |=> !pready);

  ready_low_in_reset :
  assert property (@(posedge apb_clk) apb_armed_q && apb_rst |-> !pready);

  request_after_ack_low :
  assert property (@(posedge apb_clk) disable iff (apb_rst || !apb_armed_q) apb_armed_q && $rose(
      req
  ) |-> !ack_apb);

  request_held :
  assert property (@(posedge apb_clk) disable iff (apb_rst || !apb_armed_q) apb_armed_q && $past(
      req && !ack_apb && !core_rst_apb
  ) |-> req);

  // ==========================================================================
  // Core side
  // ==========================================================================

  access_one_cycle :
  assert property (@(posedge clk) disable iff (rst || !core_armed_q) acc_valid |=> !acc_valid);

  ack_after_access :
  assert property (@(posedge clk) disable iff (rst || !core_armed_q) core_armed_q && $rose(
      ack
  ) |-> $past(
      acc_valid
  ));

  no_access_in_reset :
  assert property (@(posedge clk) core_armed_q && rst |-> !acc_valid);

endmodule

bind jj_apb_cdc jj_apb_cdc_chk u_jj_apb_cdc_chk (
    .apb_clk     (apb_clk),
    .apb_rst     (apb_rst),
    .core_rst_apb(core_rst_apb),
    .psel        (psel),
    .penable     (penable),
    .pready      (pready),
    .req         (req),
    .ack_apb     (ack_apb),
    .clk         (clk),
    .rst         (rst),
    .acc_valid   (acc_valid),
    .ack         (ack)
);
