# Hold of a netlist at the fast corner, with ideal clocks
#
# Synthesis times setup only, so hold is checked in OpenSTA, which also shows
# that the constraints run in the layout's timer.
#
# Environment: STA_NETLIST, STA_TOP, STA_SDC, STA_LIBS (fast corner, macros last), STA_OUT

foreach lib $env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $env(STA_NETLIST)
link_design $env(STA_TOP)
read_sdc $env(STA_SDC)

set out $env(STA_OUT)
set worst [worst_slack -min]
set total [total_negative_slack -min]
set channel [open $out w]
puts $channel "hold worst slack [format %.1f $worst]"
puts $channel "hold total negative slack [format %.1f $total]"
close $channel
report_checks -path_delay min -group_path_count 5 -format full > $out.paths
