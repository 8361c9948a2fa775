[tasks]
lanes4
lanes8
lanes16

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
lanes4: read_slang -G LANES=4 --top m112_miter jj_tables_pkg.sv jj_pkg.sv jj_peer_if.sv jj_train_if.sv jj_train_ctl.sv mutant.sv m112_miter.sv
lanes8: read_slang -G LANES=8 --top m112_miter jj_tables_pkg.sv jj_pkg.sv jj_peer_if.sv jj_train_if.sv jj_train_ctl.sv mutant.sv m112_miter.sv
lanes16: read_slang -G LANES=16 --top m112_miter jj_tables_pkg.sv jj_pkg.sv jj_peer_if.sv jj_train_if.sv jj_train_ctl.sv mutant.sv m112_miter.sv
prep -top m112_miter

[files]
{root}/rtl/common/jj_tables_pkg.sv
{root}/rtl/common/jj_pkg.sv
{root}/rtl/common/jj_peer_if.sv
{root}/rtl/common/jj_train_if.sv
{root}/rtl/ctrl/jj_train_ctl.sv
{proof}/m112_miter.sv
{mutant}
{pairs}
