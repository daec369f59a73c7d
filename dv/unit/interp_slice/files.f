tb_interp_slice.sv
