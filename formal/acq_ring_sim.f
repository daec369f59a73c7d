../rtl/cbf_pkg.sv
../rtl/cbf_acq_ring.sv
cbf_acq_ring_check.sv
tb_acq_ring_check.sv
