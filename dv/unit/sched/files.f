tb_sched.sv
