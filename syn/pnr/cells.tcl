# Cell counts of the loaded layout: logic cells, hold buffers and macros, without taps
# and fillers. Hold buffers are known by the name that timing repair gives them.

proc write_cell_counts { path } {
  set logic 0
  set hold 0
  set macros 0
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    set type [$master getType]
    if { [$master isFiller] || [regexp {^(CORE_WELLTAP|CORE_SPACER|CORE_ANTENNACELL|ENDCAP)} $type] } {
      continue
    }
    if { [string match BLOCK* $type] } {
      incr macros
      continue
    }
    incr logic
    if { [string match hold* [$inst getName]] } {
      incr hold
    }
  }
  set report [open $path w]
  puts $report "logic_cells $logic"
  puts $report "hold_buffers $hold"
  puts $report "macros $macros"
  close $report
}
