rtl/common/jj_tables_pkg.sv
rtl/common/jj_pkg.sv
rtl/common/jj_sram_sp.sv
rtl/common/jj_clock_gate.sv
rtl/common/jj_sync.sv
rtl/common/jj_reset_sync.sv
