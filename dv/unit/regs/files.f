tb_regs.sv
