# M58 against the clean delay build, at the small size only. Its two depths leave the
# row offset one bit wide, and step - 1 and step + 1 agree in that bit. At the full
# size the two differ, so this proof says nothing there.
# The window index table is read as a ROM, which the solver flow does not take, so it is
# mapped to logic on both sides.
[gold]
read_slang @DEFINES@ --ignore-assertions --keep-hierarchy --top cbf_delay_build @GOLD@/cbf_pkg.sv @GOLD@/cbf_delay_sqrt.sv @GOLD@/cbf_delay_build.sv
prep -top cbf_delay_build
memory_map
dffunmap

[gate]
read_slang @DEFINES@ --ignore-assertions --keep-hierarchy --top cbf_delay_build @GATE@/cbf_pkg.sv @GATE@/cbf_delay_sqrt.sv @GATE@/cbf_delay_build.sv
prep -top cbf_delay_build
memory_map
dffunmap

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
