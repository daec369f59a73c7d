tb_out.sv
