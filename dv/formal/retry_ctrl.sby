[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top retry_ctrl_prove jj_tables_pkg.sv jj_pkg.sv jj_retry_ctrl.sv retry_ctrl_prove.sv
prep -top retry_ctrl_prove

[files]
../../rtl/common/jj_tables_pkg.sv
../../rtl/common/jj_pkg.sv
../../rtl/tx/jj_retry_ctrl.sv
retry_ctrl_prove.sv
