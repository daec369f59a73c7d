# Cells of the placed design, before the clock tree and hold repair
source [file join [file dirname [info script]] cells.tcl]
write_cell_counts $::env(REPORTS_DIR)/4_pre_cts_cells.rpt
