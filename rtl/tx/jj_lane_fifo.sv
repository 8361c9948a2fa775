// ============================================================================
// jj_lane_fifo.sv : Fall-through flit FIFO of lane transmit
// ============================================================================

module jj_lane_fifo #(
    parameter  int unsigned DEPTH      = 6,
    parameter  int unsigned WIDTH      = 2049,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst,
    input logic scan_en,

    // Emptied without pops
    input logic flush,

    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,

    output logic                  head_valid,
    output logic [     WIDTH-1:0] head_data,
    input  logic                  take,
    output logic [COUNT_BITS-1:0] count
);

  localparam int unsigned PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [PTR_BITS-1:0] ptr_t;

  logic [WIDTH-1:0] entries    [DEPTH];
  ptr_t             write_ptr;
  ptr_t             read_ptr;
  logic             empty;
  logic             push;
  logic             pop_stored;

  function automatic ptr_t ptr_next(input ptr_t ptr);
    return ptr == ptr_t'(DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // ==========================================================================
  // Head
  // ==========================================================================
  // An empty FIFO passes the incoming flit straight to the head, so a flit
  // taken in its arrival cycle is never written.

  assign empty      = count == '0;
  assign head_valid = !flush && (!empty || in_valid);
  assign head_data  = empty ? in_data : entries[read_ptr];
  assign push       = in_valid && !flush && !(empty && take);
  assign pop_stored = take && !empty;

  // ==========================================================================
  // Entries
  // ==========================================================================
  // Each entry is written on its own gated clock, so its flops need no load
  // enable. The entry at the write pointer takes the input in every cycle
  // unless the FIFO is full, pushed or not, because it holds nothing until
  // the pointer moves on. Its clock enable then comes from registers alone.

  logic full;

  assign full = count == COUNT_BITS'(DEPTH);

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    logic             write_en;
    logic             entry_clk;
    logic [WIDTH-1:0] data_q;

    assign write_en = !full && write_ptr == ptr_t'(entry);

    jj_clock_gate u_clock_gate (
        .clk      (clk),
        .en       (write_en),
        .test_en  (scan_en),
        .clk_gated(entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      data_q <= in_data;
    end

    assign entries[entry] = data_q;
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= ptr_next(write_ptr);
      end
      if (pop_stored) begin
        read_ptr <= ptr_next(read_ptr);
      end
      if (push && !pop_stored) begin
        count <= count + 1'b1;
      end else if (pop_stored && !push) begin
        count <= count - 1'b1;
      end
    end
  end

endmodule
