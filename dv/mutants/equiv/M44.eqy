# M44 against the clean fetch stage. The landing pipe has one stage in both builds,
# so the loop that holds the mutant line copies no stage on either side.
[gold]
read_slang @DEFINES@ --ignore-assertions --keep-hierarchy --top cbf_sched_fetch @GOLD@/cbf_pkg.sv @GOLD@/cbf_sched_pkg.sv @GOLD@/cbf_sched_fifo.sv @GOLD@/cbf_sched_fetch.sv
prep -top cbf_sched_fetch
dffunmap

[gate]
read_slang @DEFINES@ --ignore-assertions --keep-hierarchy --top cbf_sched_fetch @GATE@/cbf_pkg.sv @GATE@/cbf_sched_pkg.sv @GATE@/cbf_sched_fifo.sv @GATE@/cbf_sched_fetch.sv
prep -top cbf_sched_fetch
dffunmap

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
