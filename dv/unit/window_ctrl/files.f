tb_window_ctrl.sv
