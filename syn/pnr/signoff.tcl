# Routing and per-corner timing figures of the finished layout

set block [ord::get_db_block]

# Cells after every repair
source [file join [file dirname [info script]] cells.tcl]
write_cell_counts $::env(REPORTS_DIR)/6_signoff_cells.rpt

# Nets that join two or more pins and carry no wire
set report [open $::env(REPORTS_DIR)/6_signoff_nets.rpt w]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  set type [$net getSigType]
  if { $type == "POWER" || $type == "GROUND" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
    puts $report "unrouted [$net getName]"
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted"
close $report

# Worst setup and hold path at each corner, as text and as JSON
foreach corner $::env(CORNERS) {
  foreach kind {max min} {
    set base $::env(REPORTS_DIR)/6_signoff_${corner}_${kind}
    file delete -force $base.rpt $base.json
    report_checks -path_delay $kind -corner $corner -group_path_count 1 \
      -fields {slew cap fanout} -digits 1 > $base.rpt
    report_checks -path_delay $kind -corner $corner -group_path_count 1 \
      -format json -digits 1 > $base.json
  }
}
