rtl/common/jj_sram_sp_chk.sv
rtl/common/jj_crc_pipe_chk.sv
rtl/tx/jj_tx_packer_chk.sv
rtl/tx/jj_credit_mgr_chk.sv
rtl/tx/jj_rs_enc_chk.sv
rtl/tx/jj_flit_builder_chk.sv
rtl/tx/jj_msg_sched_chk.sv
rtl/tx/jj_retry_ctrl_chk.sv
rtl/tx/jj_replay_buf_chk.sv
rtl/tx/jj_lane_tx_chk.sv
rtl/rx/jj_lane_align_chk.sv
rtl/rx/jj_lane_deskew_chk.sv
rtl/rx/jj_lane_rx_chk.sv
rtl/rx/jj_fec_dec_chk.sv
rtl/rx/jj_rx_check_chk.sv
rtl/rx/jj_reorder_buf_chk.sv
rtl/rx/jj_rx_unpack_chk.sv
rtl/ctrl/jj_ctl_arb_chk.sv
rtl/ctrl/jj_width_ctl_chk.sv
rtl/ctrl/jj_idle_ctl_chk.sv
rtl/ctrl/jj_train_ctl_chk.sv
rtl/ctrl/jj_power_mgr_chk.sv
rtl/ctrl/jj_apb_cdc_chk.sv
rtl/ctrl/jj_regs_chk.sv
rtl/top/jj_dll_chk.sv
