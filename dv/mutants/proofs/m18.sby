[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top m18_miter jj_tables_pkg.sv jj_pkg.sv jj_retry_ctrl.sv mutant.sv m18_miter.sv
prep -top m18_miter

[files]
{root}/rtl/common/jj_tables_pkg.sv
{root}/rtl/common/jj_pkg.sv
{root}/rtl/tx/jj_retry_ctrl.sv
{proof}/m18_miter.sv
{mutant}
