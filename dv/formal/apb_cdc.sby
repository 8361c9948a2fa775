[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang --top apb_cdc_prove jj_regs_pkg.sv jj_sync.sv jj_apb_cdc.sv apb_cdc_prove.sv
prep -top apb_cdc_prove

[files]
../../rtl/common/jj_regs_pkg.sv
../../rtl/common/jj_sync.sv
../../rtl/ctrl/jj_apb_cdc.sv
apb_cdc_prove.sv
