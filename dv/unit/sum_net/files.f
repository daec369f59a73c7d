tb_sum_net.sv
