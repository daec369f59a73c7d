-F ../../sim_models.f
tb_datapath.sv
