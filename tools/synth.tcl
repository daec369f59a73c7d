# Synthesis of one top against the block constraints, with its reports
#
# Words: top file_list sdc out_dir threads libs lefs dont_use defines margin stages keep json
# stages, if not empty, is a folder for the design at inner stages, which guides
# the equivalence checker and does not change the netlist. keep lists the modules
# that are built once and instantiated as such, and json, if 1, adds the netlist as
# JSON and the list of buffer and inverter cells for the fan-out count. Lists are
# Tcl lists; the Liberty files are read in the order given, so the standard cells
# come first (they set the units) and the macros last.

lassign $argv top file_list sdc out_dir threads libs lefs dont_use defines margin stages keep json

# File lists
# Only the forms our lists use are read: comments, -f/-F, +define+ and source files.
proc read_file_list {path defines_var sources_var} {
  upvar $defines_var defs
  upvar $sources_var srcs
  set base [file dirname $path]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set pending {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    foreach word $line {
      if {$pending ne ""} {
        set list_path [expr {$pending eq "-F" ? [file join $base $word] : $word}]
        read_file_list $list_path defs srcs
        set pending {}
      } elseif {$word eq "-F" || $word eq "-f"} {
        set pending $word
      } elseif {[string match "+define+*" $word]} {
        foreach name [lrange [split $word +] 2 end] {
          if {$name ne ""} { lappend defs $name }
        }
      } elseif {[string match "+incdir+*" $word] || [string match "-*" $word]} {
        error "file list $path: unsupported word $word"
      } else {
        lappend srcs [file join $base $word]
      }
    }
  }
}

set list_defines {}
set sources {}
read_file_list $file_list list_defines sources
set sources [concat $sources [glob -nocomplain syn/macros/*.v]]

# Libraries
set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
if {[llength $lefs]} {
  read_lef $lefs
}
if {[llength $dont_use]} {
  set_dont_use -quiet $dont_use
}

# Design
set rtl_options [list -top $top -empty_blackboxes]
foreach name [concat $list_defines $defines] {
  lappend rtl_options -define $name
}
read_rtl {*}$rtl_options $sources

# Repeated units are built once and stay modules with the ports of the source
if {[llength $keep]} {
  set_keep_hierarchy -ports {*}$keep
}

# Registers hold the value of the source, for gate-level simulation and equivalence
set_design_rules -same_polarity

# Where units are kept (the full size), registers equal to others stay too: the RTL
# copies its broadcasts once per channel group so that no register drives more
# than one group, and by default gatesyn joins such copies back into one. The
# reduced block keeps its earlier flat build for the netlist checks, where the
# joined copies change nothing; with the registers kept it missed by 29 ps in the
# delay generator's product.
if {[llength $keep]} {
  set_keep_registers
}

# An optional margin makes synthesis aim inside the period. Its own estimate can
# call a path met that its timing report shows late, mostly where it chose a slow
# adder, and the margin trades a little area for those. The constraints and the
# reports keep the full period.
if {$margin ne "" && $margin > 0} {
  set_layout_estimate -figures [list derate $margin]
}

# The two-clock capture store and the channel buffers are flop arrays by design,
# as the kit has no two-clock macro, so the limit only guards against a runaway array.
set_memory_limit 131072

read_sdc $sdc
if {$stages ne ""} {
  file delete -force $stages
  synthesize -stages $stages
} else {
  synthesize
}

# Reports
file mkdir $out_dir
report_results > $out_dir/results.rpt
report_memories > $out_dir/memories.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_check_types > $out_dir/design_rules.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 10 -digits 1 > $out_dir/paths.rpt

# One section per clock pair: the worst endpoints, and every endpoint that fails.
# Endpoints that pass are left out, so the lists stay small at full size.
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_full_name $clock]
}
set channel [open $out_dir/clocks.txt w]
puts $channel $clock_names
close $channel
foreach launch $clock_names {
  foreach capture $clock_names {
    report_checks -from [get_clocks $launch] -to [get_clocks $capture] \
      -path_count 200 -format end -digits 1 > $out_dir/worst.$launch.$capture.rpt
    report_checks -from [get_clocks $launch] -to [get_clocks $capture] \
      -path_count 1000000 -slack_max 0 -format end -digits 1 > $out_dir/failing.$launch.$capture.rpt
  }
}

write_netlist $out_dir/$top.v

if {$json eq "1"} {
  write_json $out_dir/$top.json
  set channel [open $out_dir/buffers.txt w]
  foreach cell [get_lib_cells *] {
    if {[get_property $cell is_buffer] || [get_property $cell is_inverter]} {
      puts $channel [get_name $cell]
    }
  }
  close $channel
}
