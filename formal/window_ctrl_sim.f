../rtl/cbf_pkg.sv
../rtl/cbf_window_ctrl.sv
cbf_window_ctrl_check.sv
tb_window_ctrl_check.sv
