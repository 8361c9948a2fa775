[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top fec_locate_prove jj_tables_pkg.sv jj_pkg.sv jj_rx_flit_if.sv jj_dec_flit_if.sv jj_clock_gate_open.sv jj_fec_dec.sv fec_locate_prove.sv
prep -top fec_locate_prove
flatten
cutpoint w:u_fec_dec.syn_q

[files]
../../rtl/common/jj_tables_pkg.sv
../../rtl/common/jj_pkg.sv
../../rtl/common/jj_rx_flit_if.sv
../../rtl/common/jj_dec_flit_if.sv
../../rtl/rx/jj_fec_dec.sv
jj_clock_gate_open.sv
fec_locate_prove.sv
