[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang --top lane_gate_prove -G GATE=2 jj_tables_pkg.sv jj_pkg.sv jj_rx_flit_if.sv jj_lane_ctl_if.sv jj_peer_if.sv jj_clock_gate.sv jj_lane_align.sv jj_lane_deskew.sv jj_lane_rx.sv lane_gate_prove.sv
prep -top lane_gate_prove

[files]
../../rtl/common/jj_tables_pkg.sv
../../rtl/common/jj_pkg.sv
../../rtl/common/jj_rx_flit_if.sv
../../rtl/common/jj_lane_ctl_if.sv
../../rtl/common/jj_peer_if.sv
../../rtl/rx/jj_lane_align.sv
../../rtl/rx/jj_lane_deskew.sv
../../rtl/rx/jj_lane_rx.sv
../../rtl/common/jj_clock_gate.sv
lane_gate_prove.sv
