tb_compound.sv
