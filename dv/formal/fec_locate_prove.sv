// ============================================================================
// fec_locate_prove.sv : FEC error locate against the outcome table
// ============================================================================

module fec_locate_prove
  import jj_pkg::*;
(
    input logic  clk,
    input logic  rst,
    input logic  in_valid,
    input flit_t in_flit
);

  // The syndrome register is cut in the .sby script, so the locate logic of
  // each codeword sees every pair of syndromes

  function automatic logic [7:0] gf_double(input logic [7:0] operand);
    return operand[7] ? ({operand[6:0], 1'b0} ^ 8'h1D) : {operand[6:0], 1'b0};
  endfunction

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

  // ==========================================================================
  // Reference
  // ==========================================================================
  // Syndrome table of the Interface Specification, section 3.5, with a log
  // table of its own, made at elaboration by stepping the field from 1

  typedef logic [7:0] log_table_t[256];

  function automatic log_table_t field_logs();
    log_table_t logs;
    logic [7:0] power;
    logs  = '{default: 8'd0};
    power = 8'h01;
    for (int exponent = 0; exponent < 255; exponent++) begin
      logs[power] = 8'(exponent);
      power       = gf_double(power);
    end
    return logs;
  endfunction

  localparam log_table_t FIELD_LOG = field_logs();

  // ==========================================================================
  // Properties
  // ==========================================================================
  // One miter for each codeword, each on its own half of the syndromes

  for (genvar codeword = 0; codeword < 2; codeword++) begin : g_codeword
    logic [7:0] s0;
    logic [7:0] s1;
    logic [8:0] log_s0;
    logic [8:0] log_s1;
    logic [8:0] distance;
    logic       expect_found;
    logic [6:0] expect_symbol;

    assign s0 = u_fec_dec.syn_q[16*codeword+:8];
    assign s1 = u_fec_dec.syn_q[16*codeword+8+:8];
    assign log_s0 = 9'(FIELD_LOG[s0]);
    assign log_s1 = 9'(FIELD_LOG[s1]);
    assign distance = (log_s1 >= log_s0) ? log_s1 - log_s0 : log_s1 + 9'd255 - log_s0;
    assign expect_found = s0 != 8'd0 && s1 != 8'd0 && distance <= 9'(RS_SYMBOLS - 1);
    assign expect_symbol = 7'(9'(RS_SYMBOLS - 1) - distance);

    always_comb begin
      locate_error_free : assert (u_fec_dec.error_free[codeword] == (s0 == 8'd0 && s1 == 8'd0));
      locate_single : assert (u_fec_dec.single_error[codeword] == expect_found);
      if (expect_found) begin
        locate_symbol : assert (u_fec_dec.error_symbol[codeword] == expect_symbol);
      end
    end
  end

endmodule
