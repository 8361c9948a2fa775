// ============================================================================
// fec_gate_prove.sv : FEC decoder stage clock gate enables
// ============================================================================

module fec_gate_prove
  import jj_pkg::*;
#(
    parameter int unsigned GATE = 0
) (
    input logic  clk,
    input logic  rst,
    input logic  in_valid,
    input flit_t in_flit
);

  localparam int unsigned GATE_SYNDROME = 0;
  localparam int unsigned GATE_CORRECT = 1;

  // ==========================================================================
  // Decoder
  // ==========================================================================

  jj_rx_flit_if rx ();
  jj_dec_flit_if dec ();

  assign rx.valid = in_valid;
  assign rx.flit  = in_flit;

  jj_fec_dec u_fec_dec (
      .clk                (clk),
      .rst                (rst),
      .scan_en            (1'b0),
      .rx                 (rx),
      .dec                (dec),
      .stage_en           (),
      .corrected_event    (),
      .uncorrectable_event()
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A flit that leaves the decoder and is not a clean null passed the
  // syndrome stage two cycles earlier and the correct stage one cycle
  // earlier, and each stage register took it through its gate, because
  // neither has a load enable that could stand in for a closed gate.

  logic [1:0] syndrome_open_q;
  logic       correct_open_q;

  always_ff @(posedge clk) begin
    syndrome_open_q <= {syndrome_open_q[0], u_fec_dec.u_syndrome_gate.en};
    correct_open_q  <= u_fec_dec.u_correct_gate.en;
  end

  always_comb begin
    if (started && dec.valid && !dec.null_flit) begin
      if (GATE == GATE_SYNDROME) begin
        syndrome_gate_took_flit : assert (syndrome_open_q[1]);
      end
      if (GATE == GATE_CORRECT) begin
        correct_gate_took_flit : assert (correct_open_q);
      end
    end
  end

endmodule
