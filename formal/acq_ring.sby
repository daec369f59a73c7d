# Acquisition ring proof at four slots
[tasks]
prove
pdr

[options]
prove: mode prove
prove: depth 4
pdr: mode prove

[engines]
prove: smtbmc yices
pdr: abc pdr

[script]
read_slang -DFORMAL cbf_pkg.sv cbf_acq_ring.sv cbf_acq_ring_check.sv --top cbf_acq_ring_check
prep -top cbf_acq_ring_check

[files]
../rtl/cbf_pkg.sv
../rtl/cbf_acq_ring.sv
cbf_acq_ring_check.sv
