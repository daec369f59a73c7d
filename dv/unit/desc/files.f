tb_desc.sv
