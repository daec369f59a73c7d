# M30 against the clean channel buffer. The flop RAMs are boxed on both sides, so
# their pins are compared and not their contents, and wr_valid is left unmatched
# because the two sides differ there for a beat number that selects no row beat.
[gold]
read_slang @DEFINES@ --ignore-assertions --keep-hierarchy --top cbf_chbuf @GOLD@/cbf_pkg.sv @GOLD@/cbf_ram_flop.sv @GOLD@/cbf_chbuf.sv
blackbox cbf_ram_flop*
prep -top cbf_chbuf
dffunmap

[gate]
read_slang @DEFINES@ --ignore-assertions --keep-hierarchy --top cbf_chbuf @GATE@/cbf_pkg.sv @GATE@/cbf_ram_flop.sv @GATE@/cbf_chbuf.sv
blackbox cbf_ram_flop*
prep -top cbf_chbuf
dffunmap

[match cbf_chbuf]
gold-nomatch wr_valid
gate-nomatch wr_valid

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
