tb_acq_ring.sv
