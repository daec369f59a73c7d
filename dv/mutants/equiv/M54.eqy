# M54 against the clean descriptor check. On a tie between the angle's rows and the
# running maximum the mutant loads the maximum with its own value, so the register
# holds the same bits in both builds. rows_above itself differs on a tie, so it is
# left unmatched and the proof compares the maximum.
[gold]
read_slang @DEFINES@ --ignore-assertions --keep-hierarchy --top cbf_desc_check @GOLD@/cbf_pkg.sv @GOLD@/cbf_desc_pkg.sv @GOLD@/cbf_desc_check.sv
prep -top cbf_desc_check
dffunmap

[gate]
read_slang @DEFINES@ --ignore-assertions --keep-hierarchy --top cbf_desc_check @GATE@/cbf_pkg.sv @GATE@/cbf_desc_pkg.sv @GATE@/cbf_desc_check.sv
prep -top cbf_desc_check
dffunmap

[match cbf_desc_check]
gold-nomatch rows_above
gate-nomatch rows_above

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
