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
lanes4: read_slang -G LANES=4 --top m160_miter jj_tables_pkg.sv jj_pkg.sv jj_rx_flit_if.sv jj_lane_ctl_if.sv jj_peer_if.sv jj_clock_gate.sv jj_lane_align.sv jj_lane_deskew.sv jj_lane_rx.sv mutant.sv m160_miter.sv
lanes8: read_slang -G LANES=8 --top m160_miter jj_tables_pkg.sv jj_pkg.sv jj_rx_flit_if.sv jj_lane_ctl_if.sv jj_peer_if.sv jj_clock_gate.sv jj_lane_align.sv jj_lane_deskew.sv jj_lane_rx.sv mutant.sv m160_miter.sv
lanes16: read_slang -G LANES=16 --top m160_miter jj_tables_pkg.sv jj_pkg.sv jj_rx_flit_if.sv jj_lane_ctl_if.sv jj_peer_if.sv jj_clock_gate.sv jj_lane_align.sv jj_lane_deskew.sv jj_lane_rx.sv mutant.sv m160_miter.sv
prep -top m160_miter
peepopt
opt_clean

[files]
{root}/rtl/common/jj_tables_pkg.sv
{root}/rtl/common/jj_pkg.sv
{root}/rtl/common/jj_rx_flit_if.sv
{root}/rtl/common/jj_lane_ctl_if.sv
{root}/rtl/common/jj_peer_if.sv
{root}/rtl/common/jj_clock_gate.sv
{root}/rtl/rx/jj_lane_align.sv
{root}/rtl/rx/jj_lane_deskew.sv
{root}/rtl/rx/jj_lane_rx.sv
{proof}/m160_miter.sv
{mutant}
{pairs}
