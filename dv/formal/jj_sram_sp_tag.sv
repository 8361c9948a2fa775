// ============================================================================
// jj_sram_sp_tag.sv : RAM model keeping bit 0 of each word
// ============================================================================

// The proofs that use this model carry a one-bit tag in bit 0 of the payload
// and hold every other bit at zero. A word that was never written, or was
// lost to sleep, reads back as a free value.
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

  logic [WORDS-1:0] tag;
  logic [WORDS-1:0] word_kept;
  logic             read_tag;
  logic             read_kept;

  (* anyseq *)logic             lost_tag;

  always_ff @(posedge clk) begin
    if (en && !sleep) begin
      if (we) begin
        tag[addr] <= wdata[0];
      end else begin
        read_tag <= tag[addr];
      end
    end
  end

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

  assign rdata = {{(WIDTH - 1) {1'b0}}, read_kept ? read_tag : lost_tag};

endmodule
