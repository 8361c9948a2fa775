// ============================================================================
// jj_pkg_tb.sv : Exposes jj_pkg functions to the package test
// ============================================================================

module jj_pkg_tb
  import jj_pkg::*;
(
    input  flit_t                        flit_in,
    output crc_t                         crc_out,
    output par_t                         par_out,
    output syn_t                         syn_out,
    input  logic   [                7:0] gf_a,
    input  logic   [                7:0] gf_b,
    output logic   [                7:0] gf_product,
    input  hdr_t                         hdr_in,
    output flit_t                        null_out,
    output crc_t                         stamp_crc,
    output par_t                         stamp_par,
    input  scr_t                         scr_in,
    output word_t                        scr_word,
    output scr_t                         scr_state,
    input  logic   [   LANE_ID_BITS-1:0] ts_lane,
    input  logic   [    WCOUNT_BITS-1:0] ts_wcount,
    input  logic   [WIDTH_CODE_BITS-1:0] ts_width,
    input  logic   [                1:0] ts_depth,
    input  logic                         ts_reseed,
    input  logic                         ts_live,
    input  logic                         ts_aligned,
    output word_t                        ts_word,
    output logic                         ts_valid,
    input  word_t                        ts_probe,
    output logic                         ts_probe_valid,
    output scr_t                         seed_out,
    input  logic   [WIDTH_CODE_BITS-1:0] width_code,
    output width_e                       clamp_x4,
    output width_e                       clamp_x8,
    output width_e                       clamp_x16,
    output logic   [      MAX_LANES-1:0] mask_x4,
    output logic   [      MAX_LANES-1:0] mask_x8,
    output logic   [      MAX_LANES-1:0] mask_x16
);

  assign crc_out = crc_flit(flit_in);
  assign par_out = rs_parity(flit_in[RS_SPAN_BITS-1:0]);
  assign syn_out = rs_syndromes(flit_in);
  assign gf_product = gf_mul(gf_a, gf_b);

  assign null_out = null_flit(hdr_in);
  assign stamp_crc = hdr_crc_delta({11'd0, hdr_in[STAMP_BITS-1:0]});
  assign stamp_par = hdr_par_delta({11'd0, hdr_in[STAMP_BITS-1:0]});

  assign scr_word = scr_bits(scr_in);
  assign scr_state = scr_next(scr_in);
  assign seed_out = scr_seed(ts_lane);

  assign ts_word = ts_build(
      ts_lane, ts_wcount, ts_width, depth_code_e'(ts_depth), ts_reseed, ts_live, ts_aligned
  );
  assign ts_valid = ts_is_valid(ts_word);
  assign ts_probe_valid = ts_is_valid(ts_probe);

  assign clamp_x4 = width_clamp(width_code, 4);
  assign clamp_x8 = width_clamp(width_code, 8);
  assign clamp_x16 = width_clamp(width_code, 16);
  assign mask_x4 = width_mask(width_e'(width_code), 4);
  assign mask_x8 = width_mask(width_e'(width_code), 8);
  assign mask_x16 = width_mask(width_e'(width_code), 16);

endmodule
