tb_delay_sqrt.sv
