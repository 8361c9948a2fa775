// ============================================================================
// jj_sram_sp_macro.sv : RAM wrapper mapped to ASAP7 fakeram macros
// ============================================================================

module jj_sram_sp #(
    parameter  int WORDS       = 64,
    parameter  int WIDTH       = 256,
    parameter  int SLICE_WIDTH = WIDTH,
    localparam int ADDR_WIDTH  = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata,
    input  logic                  sleep
);

  localparam int MACRO_ROWS  = 64;
  localparam int MACRO_WIDTH = 256;
  localparam int MACRO_ADDR  = 6;
  localparam int COLUMNS     = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  if (WORDS > MACRO_ROWS) begin : g_too_deep
    $error("jj_sram_sp: %0d words exceed the %0d rows of fakeram7_64x256", WORDS, MACRO_ROWS);
  end

  logic                           access;
  logic [     MACRO_ADDR-1:0]     macro_addr;
  logic [COLUMNS*MACRO_WIDTH-1:0] write_data;
  logic [COLUMNS*MACRO_WIDTH-1:0] read_data;

  // The macro has no sleep pin, so sleep only blocks the chip enable, which
  // is what the behavioural model does with an access. Retention and the
  // leakage saved in sleep are not modelled.
  assign access     = en && !sleep;
  assign macro_addr = MACRO_ADDR'(addr);
  assign write_data = (COLUMNS * MACRO_WIDTH)'(wdata);

  // Columns of one word
  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (access),
        .we_in  (we),
        .addr_in(macro_addr),
        .wd_in  (write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
        .rd_out (read_data[column*MACRO_WIDTH+:MACRO_WIDTH])
    );
  end

  assign rdata = read_data[WIDTH-1:0];

endmodule
