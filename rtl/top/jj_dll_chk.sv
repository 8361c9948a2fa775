// ============================================================================
// jj_dll_chk.sv : Datapath clock gate assertions for jj_dll
// ============================================================================

module jj_dll_chk (
    input logic clk,
    input logic rst,
    input logic datapath_sleep,
    input logic datapath_open_q,
    input logic datapath_open,
    input logic datapath_busy
);

  // Set one cycle after reset, so $past never looks into the time before it
  logic armed_q;

  always_ff @(posedge clk) begin
    armed_q <= !rst;
  end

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

  default disable iff (!reset_seen || rst);

  // Datapath clock gate
  gate_known :
  assert property (!$isunknown({datapath_sleep, datapath_open}));

  gate_enable_registered :
  assert property (armed_q |-> datapath_open_q == !$past(datapath_sleep));

  gate_open_when_awake :
  assert property (armed_q && !$past(datapath_sleep) |-> datapath_open);

  // A unit stopped with a flit inside would hold its valid outputs high
  gate_closed_only_when_quiet :
  assert property (datapath_sleep |-> !datapath_busy);

  gate_open_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> datapath_open);

endmodule

bind jj_dll jj_dll_chk u_jj_dll_chk (
    .clk            (core_clk),
    .rst            (rst),
    .datapath_sleep (datapath_sleep),
    .datapath_open_q(datapath_open_q),
    .datapath_open  (datapath_open),
    .datapath_busy  (datapath_busy)
);
