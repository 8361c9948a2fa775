[options]
mode bmc
depth 20
multiclock on

[engines]
abc bmc3

[script]
read_slang --top reorder_buf_prove jj_tables_pkg.sv jj_pkg.sv jj_rob_if.sv jj_local_if.sv jj_payload_if.sv jj_clock_gate.sv jj_sram_sp_tag.sv jj_reorder_queue.sv jj_reorder_buf.sv reorder_buf_prove.sv
prep -top reorder_buf_prove

[files]
../../rtl/common/jj_tables_pkg.sv
../../rtl/common/jj_pkg.sv
../../rtl/common/jj_rob_if.sv
../../rtl/common/jj_local_if.sv
../../rtl/common/jj_payload_if.sv
../../rtl/common/jj_clock_gate.sv
jj_sram_sp_tag.sv
../../rtl/rx/jj_reorder_queue.sv
../../rtl/rx/jj_reorder_buf.sv
reorder_buf_prove.sv
