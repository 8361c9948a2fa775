[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top credit_mgr_prove jj_tables_pkg.sv jj_pkg.sv jj_credit_if.sv jj_credit_ret_if.sv jj_peer_if.sv jj_credit_mgr.sv credit_mgr_prove.sv
prep -top credit_mgr_prove

[files]
../../rtl/common/jj_tables_pkg.sv
../../rtl/common/jj_pkg.sv
../../rtl/common/jj_credit_if.sv
../../rtl/common/jj_credit_ret_if.sv
../../rtl/common/jj_peer_if.sv
../../rtl/tx/jj_credit_mgr.sv
credit_mgr_prove.sv
