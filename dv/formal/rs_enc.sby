[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top rs_enc_prove jj_tables_pkg.sv jj_pkg.sv jj_clock_gate_open.sv jj_rs_enc.sv rs_enc_prove.sv
prep -top rs_enc_prove

[files]
../../rtl/common/jj_tables_pkg.sv
../../rtl/common/jj_pkg.sv
../../rtl/tx/jj_rs_enc.sv
jj_clock_gate_open.sv
rs_enc_prove.sv
