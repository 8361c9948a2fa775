// ============================================================================
// jj_apb_cdc_chk.sv : APB handshake and crossing assertions
// ============================================================================

module jj_apb_cdc_chk
  import jj_regs_pkg::*;
(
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
    input logic ack,

    input logic                     pslverr,
    input logic                     pwrite,
    input logic [REG_ADDR_BITS-1:0] paddr,
    input logic [             31:0] pwdata,
    input logic [             31:0] prdata,
    input logic                     acc_write,
    input logic [REG_ADDR_BITS-1:0] acc_addr,
    input logic [             31:0] acc_wdata,
    input logic [             31:0] acc_rdata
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

  // The core reset asserts between two edges, so the access of that cycle
  // can still show at the first edge in reset, where every register takes
  // the reset first. The check starts at the edge after it.
  no_access_in_reset :
  assert property (@(posedge clk) core_reset_seen && $past(core_reset_seen && rst) |-> !acc_valid);

  // ==========================================================================
  // Transfers against core accesses
  // ==========================================================================
  // Each transfer that completes without error made exactly one core
  // access, with the fields of the transfer, and returns the read data of
  // that access. The access count runs from the first core reset on, and
  // the transfer count takes it over at every reset and every error. A core
  // access after an APB reset carries the fields of the transfer that raised
  // req, whatever the bus shows by then.

  logic [              1:0] accesses;
  logic [              1:0] completions;
  logic [             31:0] read_data;

  logic                     request_q;
  logic                     bus_write_q;
  logic [REG_ADDR_BITS-1:0] bus_addr_q;
  logic [             31:0] bus_wdata_q;
  logic                     transfer_write_q;
  logic [REG_ADDR_BITS-1:0] transfer_addr_q;
  logic [             31:0] transfer_wdata_q;
  logic                     request_rise;
  logic                     transfer_write;
  logic [REG_ADDR_BITS-1:0] transfer_addr;
  logic [             31:0] transfer_wdata;

  // Fields of the transfer that raised req
  always_ff @(posedge apb_clk) begin
    request_q   <= req;
    bus_write_q <= pwrite;
    bus_addr_q  <= paddr;
    bus_wdata_q <= pwdata;
    if (request_rise) begin
      transfer_write_q <= bus_write_q;
      transfer_addr_q  <= bus_addr_q;
      transfer_wdata_q <= bus_wdata_q;
    end
  end

  assign request_rise   = req && !request_q;
  assign transfer_write = request_rise ? bus_write_q : transfer_write_q;
  assign transfer_addr  = request_rise ? bus_addr_q : transfer_addr_q;
  assign transfer_wdata = request_rise ? bus_wdata_q : transfer_wdata_q;

  always_ff @(posedge clk) begin
    if (!core_reset_seen) begin
      accesses <= '0;
    end else if (acc_valid) begin
      accesses  <= accesses + 1'b1;
      read_data <= acc_rdata;
    end
  end

  always_ff @(posedge apb_clk) begin
    if (apb_rst || core_rst_apb || (pready && pslverr)) begin
      completions <= accesses;
    end else if (pready && !pslverr) begin
      completions <= completions + 1'b1;
    end
  end

  one_access_per_transfer :
  assert property (@(posedge apb_clk) disable iff (apb_rst || core_rst_apb || !apb_armed_q)
      pready && !pslverr |-> accesses == completions + 2'd1);

  read_data_returned :
  assert property (@(posedge apb_clk) disable iff (apb_rst || core_rst_apb || !apb_armed_q)
      pready && !pslverr && !pwrite |-> prdata == read_data);

  access_fields :
  assert property (@(posedge clk) disable iff (rst || !core_armed_q)
      acc_valid |-> acc_write == transfer_write && acc_addr == transfer_addr &&
      acc_wdata == transfer_wdata);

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
    .ack         (ack),
    .pslverr     (pslverr),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .prdata      (prdata),
    .acc_write   (acc_write),
    .acc_addr    (acc_addr),
    .acc_wdata   (acc_wdata),
    .acc_rdata   (acc_rdata)
);
