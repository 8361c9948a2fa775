[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang --top lane_tx_gate_prove jj_tables_pkg.sv jj_pkg.sv jj_enc_flit_if.sv jj_stamp_if.sv jj_lane_ctl_if.sv jj_clock_gate.sv jj_lane_fifo.sv jj_lane_tx.sv lane_tx_gate_prove.sv
prep -top lane_tx_gate_prove
flatten
cutpoint w:u_lane_tx.g_lane*lane_word

[files]
../../rtl/common/jj_tables_pkg.sv
../../rtl/common/jj_pkg.sv
../../rtl/common/jj_enc_flit_if.sv
../../rtl/common/jj_stamp_if.sv
../../rtl/common/jj_lane_ctl_if.sv
../../rtl/common/jj_clock_gate.sv
../../rtl/tx/jj_lane_fifo.sv
../../rtl/tx/jj_lane_tx.sv
lane_tx_gate_prove.sv
