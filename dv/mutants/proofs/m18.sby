[tasks]
depth64
depth128
depth256

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
depth64: read_slang -G DEPTH=64 --top m18_miter jj_tables_pkg.sv jj_pkg.sv jj_retry_ctrl.sv mutant.sv m18_miter.sv
depth128: read_slang -G DEPTH=128 --top m18_miter jj_tables_pkg.sv jj_pkg.sv jj_retry_ctrl.sv mutant.sv m18_miter.sv
depth256: read_slang -G DEPTH=256 --top m18_miter jj_tables_pkg.sv jj_pkg.sv jj_retry_ctrl.sv mutant.sv m18_miter.sv
prep -top m18_miter

[files]
{root}/rtl/common/jj_tables_pkg.sv
{root}/rtl/common/jj_pkg.sv
{root}/rtl/tx/jj_retry_ctrl.sv
{proof}/m18_miter.sv
{mutant}
{pairs}
