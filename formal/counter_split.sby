# Split counter proof at the register file's widths
[tasks]
prove

[options]
prove: mode prove
prove: depth 6

[engines]
prove: smtbmc bitwuzla

[script]
read_slang -DFORMAL cbf_pkg.sv cbf_counter_split.sv cbf_counter_split_check.sv --top cbf_counter_split_check
prep -top cbf_counter_split_check

[files]
../rtl/cbf_pkg.sv
../rtl/cbf_counter_split.sv
cbf_counter_split_check.sv
