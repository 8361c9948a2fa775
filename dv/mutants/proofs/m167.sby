[tasks]
lanes4 miter
lanes8 miter
lanes16 miter
lane4 lane
lane8 lane
lane16 lane

[options]
mode prove
depth 4
lane: multiclock on

[engines]
smtbmc yices

[script]
lanes4: read_slang -G LANES=4 --top m167_config jj_tables_pkg.sv jj_pkg.sv jj_lane_ctl_if.sv jj_peer_if.sv jj_ctl_msg_if.sv jj_train_if.sv jj_ctl_arb.sv jj_width_ctl.sv jj_idle_ctl.sv jj_train_ctl.sv jj_power_mgr.sv tb_jj_power_mgr.sv mutant.sv power_mgr_pair.sv m167_miter.sv
lanes8: read_slang -G LANES=8 --top m167_config jj_tables_pkg.sv jj_pkg.sv jj_lane_ctl_if.sv jj_peer_if.sv jj_ctl_msg_if.sv jj_train_if.sv jj_ctl_arb.sv jj_width_ctl.sv jj_idle_ctl.sv jj_train_ctl.sv jj_power_mgr.sv tb_jj_power_mgr.sv mutant.sv power_mgr_pair.sv m167_miter.sv
lanes16: read_slang -G LANES=16 --top m167_config jj_tables_pkg.sv jj_pkg.sv jj_lane_ctl_if.sv jj_peer_if.sv jj_ctl_msg_if.sv jj_train_if.sv jj_ctl_arb.sv jj_width_ctl.sv jj_idle_ctl.sv jj_train_ctl.sv jj_power_mgr.sv tb_jj_power_mgr.sv mutant.sv power_mgr_pair.sv m167_miter.sv
miter: prep -top power_mgr_pair
lane4: read_slang -G LANES=4 --top m167_lane jj_tables_pkg.sv jj_pkg.sv jj_enc_flit_if.sv jj_stamp_if.sv jj_lane_ctl_if.sv jj_clock_gate.sv jj_lane_fifo.sv jj_lane_tx.sv m167_lane.sv
lane8: read_slang -G LANES=8 --top m167_lane jj_tables_pkg.sv jj_pkg.sv jj_enc_flit_if.sv jj_stamp_if.sv jj_lane_ctl_if.sv jj_clock_gate.sv jj_lane_fifo.sv jj_lane_tx.sv m167_lane.sv
lane16: read_slang -G LANES=16 --top m167_lane jj_tables_pkg.sv jj_pkg.sv jj_enc_flit_if.sv jj_stamp_if.sv jj_lane_ctl_if.sv jj_clock_gate.sv jj_lane_fifo.sv jj_lane_tx.sv m167_lane.sv
lane: prep -top m167_lane

[files]
{root}/rtl/common/jj_tables_pkg.sv
{root}/rtl/common/jj_pkg.sv
{root}/rtl/common/jj_lane_ctl_if.sv
{root}/rtl/common/jj_peer_if.sv
{root}/rtl/common/jj_ctl_msg_if.sv
{root}/rtl/common/jj_train_if.sv
{root}/rtl/common/jj_enc_flit_if.sv
{root}/rtl/common/jj_stamp_if.sv
{root}/rtl/common/jj_clock_gate.sv
{root}/rtl/ctrl/jj_ctl_arb.sv
{root}/rtl/ctrl/jj_width_ctl.sv
{root}/rtl/ctrl/jj_idle_ctl.sv
{root}/rtl/ctrl/jj_train_ctl.sv
{root}/rtl/ctrl/jj_power_mgr.sv
{root}/rtl/tx/jj_lane_fifo.sv
{root}/rtl/tx/jj_lane_tx.sv
{root}/dv/unit/power_mgr/tb_jj_power_mgr.sv
{proof}/power_mgr_pair.sv
{proof}/m167_miter.sv
{proof}/m167_lane.sv
{mutant}
{pairs}
