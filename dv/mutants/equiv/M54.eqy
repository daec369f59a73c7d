# M54 against the clean descriptor check. On a tie the mutant loads the running
# maximum with the value it already holds, so every register's next state is equal on
# both sides. rows_above itself differs on a tie and is left unmatched. Each net's bits
# are joined into one partition, because a partition per bit made thousands and took
# over an hour.
[gold]
read_slang @DEFINES@ --ignore-assertions --top cbf_desc_check @GOLD@/cbf_pkg.sv @GOLD@/cbf_axi_pkg.sv @GOLD@/cbf_desc_pkg.sv @GOLD@/cbf_desc_check.sv
prep -top cbf_desc_check
dffunmap

[gate]
read_slang @DEFINES@ --ignore-assertions --top cbf_desc_check @GATE@/cbf_pkg.sv @GATE@/cbf_axi_pkg.sv @GATE@/cbf_desc_pkg.sv @GATE@/cbf_desc_check.sv
prep -top cbf_desc_check
dffunmap

[match cbf_desc_check]
gold-nomatch rows_above
gate-nomatch rows_above

[collect cbf_desc_check]
join *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
