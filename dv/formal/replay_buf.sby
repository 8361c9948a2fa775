[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top replay_buf_prove jj_tables_pkg.sv jj_pkg.sv jj_peer_if.sv jj_replay_if.sv jj_sram_sp_mark.sv jj_retry_ctrl.sv jj_replay_buf.sv replay_buf_prove.sv
prep -top replay_buf_prove

[files]
../../rtl/common/jj_tables_pkg.sv
../../rtl/common/jj_pkg.sv
../../rtl/common/jj_peer_if.sv
../../rtl/common/jj_replay_if.sv
jj_sram_sp_mark.sv
../../rtl/tx/jj_retry_ctrl.sv
../../rtl/tx/jj_replay_buf.sv
replay_buf_prove.sv
