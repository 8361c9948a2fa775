[tasks]
lanes4 miter
lanes8 miter
lanes16 miter
classes1 sched
classes2 sched
classes3 sched
classes4 sched

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
lanes4: read_slang -G LANES=4 --top m110_config jj_tables_pkg.sv jj_pkg.sv jj_lane_ctl_if.sv jj_peer_if.sv jj_ctl_msg_if.sv jj_train_if.sv jj_ctl_arb.sv jj_width_ctl.sv jj_idle_ctl.sv jj_train_ctl.sv jj_power_mgr.sv tb_jj_power_mgr.sv mutant.sv power_mgr_pair.sv m110_miter.sv
lanes8: read_slang -G LANES=8 --top m110_config jj_tables_pkg.sv jj_pkg.sv jj_lane_ctl_if.sv jj_peer_if.sv jj_ctl_msg_if.sv jj_train_if.sv jj_ctl_arb.sv jj_width_ctl.sv jj_idle_ctl.sv jj_train_ctl.sv jj_power_mgr.sv tb_jj_power_mgr.sv mutant.sv power_mgr_pair.sv m110_miter.sv
lanes16: read_slang -G LANES=16 --top m110_config jj_tables_pkg.sv jj_pkg.sv jj_lane_ctl_if.sv jj_peer_if.sv jj_ctl_msg_if.sv jj_train_if.sv jj_ctl_arb.sv jj_width_ctl.sv jj_idle_ctl.sv jj_train_ctl.sv jj_power_mgr.sv tb_jj_power_mgr.sv mutant.sv power_mgr_pair.sv m110_miter.sv
miter: prep -top power_mgr_pair
classes1: read_slang -G CLASSES=1 --top m110_sched jj_tables_pkg.sv jj_pkg.sv jj_stamp_if.sv jj_local_if.sv jj_credit_ret_if.sv jj_ctl_msg_if.sv jj_msg_sched.sv m110_sched.sv
classes2: read_slang -G CLASSES=2 --top m110_sched jj_tables_pkg.sv jj_pkg.sv jj_stamp_if.sv jj_local_if.sv jj_credit_ret_if.sv jj_ctl_msg_if.sv jj_msg_sched.sv m110_sched.sv
classes3: read_slang -G CLASSES=3 --top m110_sched jj_tables_pkg.sv jj_pkg.sv jj_stamp_if.sv jj_local_if.sv jj_credit_ret_if.sv jj_ctl_msg_if.sv jj_msg_sched.sv m110_sched.sv
classes4: read_slang -G CLASSES=4 --top m110_sched jj_tables_pkg.sv jj_pkg.sv jj_stamp_if.sv jj_local_if.sv jj_credit_ret_if.sv jj_ctl_msg_if.sv jj_msg_sched.sv m110_sched.sv
sched: prep -top m110_sched

[files]
{root}/rtl/common/jj_tables_pkg.sv
{root}/rtl/common/jj_pkg.sv
{root}/rtl/common/jj_lane_ctl_if.sv
{root}/rtl/common/jj_peer_if.sv
{root}/rtl/common/jj_ctl_msg_if.sv
{root}/rtl/common/jj_train_if.sv
{root}/rtl/common/jj_stamp_if.sv
{root}/rtl/common/jj_local_if.sv
{root}/rtl/common/jj_credit_ret_if.sv
{root}/rtl/ctrl/jj_ctl_arb.sv
{root}/rtl/ctrl/jj_width_ctl.sv
{root}/rtl/ctrl/jj_idle_ctl.sv
{root}/rtl/ctrl/jj_train_ctl.sv
{root}/rtl/ctrl/jj_power_mgr.sv
{root}/rtl/tx/jj_msg_sched.sv
{root}/dv/unit/power_mgr/tb_jj_power_mgr.sv
{proof}/power_mgr_pair.sv
{proof}/m110_miter.sv
{proof}/m110_sched.sv
{mutant}
{pairs}
