// ============================================================================
// jj_sram_sp_tb.sv : RAM wrapper with its checker and a reset
// ============================================================================

module jj_sram_sp_tb #(
    parameter  int WORDS       = 64,
    parameter  int WIDTH       = 256,
    parameter  int SLICE_WIDTH = WIDTH,
    localparam int ADDR_WIDTH  = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                  clk,
    input  logic                  rst,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata,
    input  logic                  sleep
);

  jj_sram_sp #(
      .WORDS      (WORDS),
      .WIDTH      (WIDTH),
      .SLICE_WIDTH(SLICE_WIDTH)
  ) u_sram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata),
      .sleep(sleep)
  );

  // The reset only arms the checker, as in a unit that owns the RAM
  jj_sram_sp_chk #(
      .WORDS     (WORDS),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_jj_sram_sp_chk (
      .clk  (clk),
      .rst  (rst),
      .en   (en),
      .we   (we),
      .addr (addr),
      .sleep(sleep)
  );

endmodule
