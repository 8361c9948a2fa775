// ============================================================================
// apb_cdc_prove.sv : APB crossing, one core access per transfer
// ============================================================================

module apb_cdc_prove
  import jj_regs_pkg::*;
(
    input logic                     apb_clk,
    input logic                     clk,
    input logic                     apb_rst,
    input logic                     rst,
    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic [REG_ADDR_BITS-1:0] paddr,
    input logic [             31:0] pwdata,
    input logic [             31:0] acc_rdata
);

  logic [             31:0] prdata;
  logic                     pready;
  logic                     pslverr;
  logic                     acc_valid;
  logic                     acc_write;
  logic [REG_ADDR_BITS-1:0] acc_addr;
  logic [             31:0] acc_wdata;

  // Both resets are held in the first cycles of their clocks, and the core
  // reset is seen in the APB domain as it is
  logic                     apb_started = 1'b0;
  logic                     core_started = 1'b0;

  always_ff @(posedge apb_clk) begin
    apb_started <= 1'b1;
  end

  always_ff @(posedge clk) begin
    core_started <= 1'b1;
  end

  jj_apb_cdc u_apb_cdc (
      .apb_clk     (apb_clk),
      .apb_rst     (apb_rst),
      .core_rst_apb(rst),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .clk         (clk),
      .rst         (rst),
      .acc_valid   (acc_valid),
      .acc_write   (acc_write),
      .acc_addr    (acc_addr),
      .acc_wdata   (acc_wdata),
      .acc_rdata   (acc_rdata)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // APB master rules: setup before access, and the transfer held until
  // PREADY. Each reset is asserted only at the start.

  logic                     in_transfer;
  logic                     last_psel;
  logic                     last_penable;
  logic                     last_pwrite;
  logic [REG_ADDR_BITS-1:0] last_paddr;
  logic [             31:0] last_pwdata;
  logic                     last_pready;

  always_ff @(posedge apb_clk) begin
    last_psel    <= psel;
    last_penable <= penable;
    last_pwrite  <= pwrite;
    last_paddr   <= paddr;
    last_pwdata  <= pwdata;
    last_pready  <= pready;
  end

  assign in_transfer = apb_started && last_psel && !last_pready;

  always_comb begin
    assume (apb_started || apb_rst);
    assume (core_started || rst);
    if (apb_started) begin
      assume (!apb_rst);
    end
    if (core_started) begin
      assume (!rst);
    end
    if (penable) begin
      assume (psel);
    end
    if (apb_started && penable && !(last_psel && !last_pready)) begin
      assume (0);
    end
    if (in_transfer) begin
      assume (psel);
      assume (penable);
      assume (pwrite == last_pwrite && paddr == last_paddr && pwdata == last_pwdata);
    end
  end

  // ==========================================================================
  // Reference
  // ==========================================================================
  // Accesses in the core and transfers completed without error in the APB
  // domain, and the read data of the last access

  logic [ 1:0] accesses;
  logic [ 1:0] completions;
  logic [31:0] read_data;

  always_ff @(posedge clk) begin
    if (rst) begin
      accesses <= '0;
    end else if (acc_valid) begin
      accesses  <= accesses + 1'b1;
      read_data <= acc_rdata;
    end
  end

  always_ff @(posedge apb_clk) begin
    if (apb_rst) begin
      completions <= '0;
    end else if (pready && !pslverr) begin
      completions <= completions + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (apb_started && core_started && !apb_rst && !rst) begin
      ready_in_access : assert (!pready || (psel && penable));
      one_access_per_transfer : assert (!pready || pslverr || accesses == completions + 2'd1);
      no_access_ahead : assert (accesses == completions || accesses == completions + 2'd1);
      read_data_returned : assert (!pready || pslverr || pwrite || prdata == read_data);
      access_fields :
      assert (!acc_valid || (acc_write == pwrite && acc_addr == paddr &&
                                             acc_wdata == pwdata && in_transfer));
    end
  end

endmodule
