[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top fec_outcome_prove jj_tables_pkg.sv jj_pkg.sv jj_rx_flit_if.sv jj_dec_flit_if.sv jj_clock_gate_open.sv jj_fec_dec.sv fec_outcome_prove.sv
prep -top fec_outcome_prove
flatten
cutpoint w:u_fec_dec.syndromes w:u_fec_dec.single_error w:u_fec_dec.error_free w:u_fec_dec.error_symbol

[files]
../../rtl/common/jj_tables_pkg.sv
../../rtl/common/jj_pkg.sv
../../rtl/common/jj_rx_flit_if.sv
../../rtl/common/jj_dec_flit_if.sv
../../rtl/rx/jj_fec_dec.sv
jj_clock_gate_open.sv
fec_outcome_prove.sv
