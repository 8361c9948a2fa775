[tasks]
lanes4
lanes8
lanes16

[options]
mode prove
depth 3
multiclock on

[engines]
smtbmc bitwuzla

[script]
lanes4: read_slang -G LANES=4 --top m111_miter jj_tables_pkg.sv jj_pkg.sv jj_enc_flit_if.sv jj_stamp_if.sv jj_lane_ctl_if.sv jj_clock_gate.sv jj_lane_fifo.sv jj_lane_tx.sv mutant.sv m111_miter.sv
lanes8: read_slang -G LANES=8 --top m111_miter jj_tables_pkg.sv jj_pkg.sv jj_enc_flit_if.sv jj_stamp_if.sv jj_lane_ctl_if.sv jj_clock_gate.sv jj_lane_fifo.sv jj_lane_tx.sv mutant.sv m111_miter.sv
lanes16: read_slang -G LANES=16 --top m111_miter jj_tables_pkg.sv jj_pkg.sv jj_enc_flit_if.sv jj_stamp_if.sv jj_lane_ctl_if.sv jj_clock_gate.sv jj_lane_fifo.sv jj_lane_tx.sv mutant.sv m111_miter.sv
prep -top m111_miter
peepopt
opt_clean

[files]
{root}/rtl/common/jj_tables_pkg.sv
{root}/rtl/common/jj_pkg.sv
{root}/rtl/common/jj_enc_flit_if.sv
{root}/rtl/common/jj_stamp_if.sv
{root}/rtl/common/jj_lane_ctl_if.sv
{root}/rtl/common/jj_clock_gate.sv
{root}/rtl/tx/jj_lane_fifo.sv
{root}/rtl/tx/jj_lane_tx.sv
{proof}/m111_miter.sv
{mutant}
{pairs}
