// ============================================================================
// jj_sram_sp.sv : Single-port RAM wrapper with sleep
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

  localparam int SLICES = (WIDTH + SLICE_WIDTH - 1) / SLICE_WIDTH;

  logic [WIDTH-1:0] read_data;

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Each slice is one array with one port, so the layout flow can map it to
  // a macro column. By default the whole word is a single slice.
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    localparam int LSB = slice * SLICE_WIDTH;
    localparam int MSB = ((LSB + SLICE_WIDTH) < WIDTH) ? (LSB + SLICE_WIDTH - 1) : (WIDTH - 1);

    logic [MSB-LSB:0] memory     [WORDS];
    logic [MSB-LSB:0] slice_read;

    always_ff @(posedge clk) begin
      if (en && !sleep) begin
        if (we) begin
          memory[addr] <= wdata[MSB:LSB];
        end else begin
          slice_read <= memory[addr];
        end
      end
    end

    assign read_data[MSB:LSB] = slice_read;
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

`ifdef SYNTHESIS
  assign rdata = read_data;
`else
  // Sleep drops the contents and a write leaves the macro output undefined,
  // so the model returns X after either. Verilator turns X into random bits.
  logic [WORDS-1:0] word_kept;
  logic             read_kept;

  always_ff @(posedge clk) begin
    if (sleep) begin
      word_kept <= '0;
    end else if (en && we) begin
      word_kept[addr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sleep) begin
      read_kept <= 1'b0;
    end else if (en) begin
      read_kept <= !we && word_kept[addr];
    end
  end

  assign rdata = read_kept ? read_data : 'x;
`endif

endmodule
