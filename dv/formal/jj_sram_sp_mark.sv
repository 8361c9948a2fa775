// ============================================================================
// jj_sram_sp_mark.sv : RAM model keeping the row of one marked word
// ============================================================================

// Bit 0 of a written word is a mark, and every other bit is ignored. The
// model keeps only the row of the last marked write and whether that row
// still holds it. A read of that row returns the mark, and every other read
// returns zero, as does a read after a write, a sleep or an unmarked write
// to the row.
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

  logic [ADDR_WIDTH-1:0] mark_row;
  logic                  mark_held;
  logic                  read_mark;

  always_ff @(posedge clk) begin
    if (sleep) begin
      mark_held <= 1'b0;
    end else if (en && we && (wdata[0] || addr == mark_row)) begin
      mark_row  <= addr;
      mark_held <= wdata[0];
    end
  end

  always_ff @(posedge clk) begin
    if (sleep) begin
      read_mark <= 1'b0;
    end else if (en) begin
      read_mark <= !we && mark_held && addr == mark_row;
    end
  end

  assign rdata = {{(WIDTH - 1) {1'b0}}, read_mark};

endmodule
