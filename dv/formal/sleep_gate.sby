[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top sleep_gate_prove jj_tables_pkg.sv jj_pkg.sv jj_idle_ctl.sv sleep_gate_prove.sv
prep -top sleep_gate_prove

[files]
../../rtl/common/jj_tables_pkg.sv
../../rtl/common/jj_pkg.sv
../../rtl/ctrl/jj_idle_ctl.sv
sleep_gate_prove.sv
