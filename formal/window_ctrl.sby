# Window controller proof at a 16-position buffer and a queue of two bands
[tasks]
prove
pdr

[options]
prove: mode prove
prove: depth 4
pdr: mode prove

[engines]
prove: smtbmc bitwuzla
pdr: abc pdr

[script]
read_slang -DFORMAL cbf_pkg.sv cbf_window_ctrl.sv cbf_window_ctrl_check.sv --top cbf_window_ctrl_check
prep -top cbf_window_ctrl_check

[files]
../rtl/cbf_pkg.sv
../rtl/cbf_window_ctrl.sv
cbf_window_ctrl_check.sv
