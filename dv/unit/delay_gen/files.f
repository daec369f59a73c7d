tb_delay_gen.sv
