# Timing constraints for the whole block and for each unit taken alone

# Times are in picoseconds, the unit of the ASAP7 libraries
set core_period 2083
set frame_period 16000

# Share of a period taken outside the block by a port's driver or receiver
set io_share_max 0.3
set io_share_min 0.05

# Earliest input. We take each input's driver to be a flop on the same clock tree, so
# its data leaves at the tree's insertion delay plus its clock-to-q and reaches the
# port over no wire. One value serves both corners, so we take the fast corner's
# figures, where hold is tightest: 60 ps of insertion delay, which every unit tree but
# the smallest exceeds there, and 30 ps for the fastest flop. Inputs of a unit with a
# longer tree, and every input at the slow corner, where the tree is about twice as
# slow, are therefore timed pessimistically.
set input_min_insertion 60
set input_min_clock_to_q 30
set input_min_wire 0
set input_min_delay [expr {$input_min_insertion + $input_min_clock_to_q + $input_min_wire}]

set core_port  [get_ports -quiet i_clk]
set frame_port [get_ports -quiet i_frame_clk]

# Clocks
set clocks {}
if {[llength $core_port]} {
  create_clock -name core_clk -period $core_period $core_port
  lappend clocks core_clk
}
if {[llength $frame_port]} {
  create_clock -name frame_clk -period $frame_period $frame_port
  lappend clocks frame_clk
}
set_clock_uncertainty 50 [get_clocks *]
set_clock_transition 20 [get_clocks *]

# Hold compares the same clock edge at launch and capture, so jitter drops out and
# only the skew that the propagated tree does not show is left, which we take as 15 ps.
set_clock_uncertainty -hold 15 [get_clocks *]

# Port delays. Every port is first timed on the core clock; the frame domain's own
# ports are then timed again on the frame clock, which replaces the first setting.
proc cbf_port_delays {clock period inputs outputs} {
  global io_share_max io_share_min input_min_delay
  if {[llength $inputs]} {
    set_input_delay -clock $clock -max [expr {$period * $io_share_max}] $inputs
    set_input_delay -clock $clock -min $input_min_delay $inputs
  }
  if {[llength $outputs]} {
    set_output_delay -clock $clock -max [expr {$period * $io_share_max}] $outputs
    set_output_delay -clock $clock -min [expr {$period * $io_share_min}] $outputs
  }
}

set data_inputs [all_inputs]
foreach clock_port [concat $core_port $frame_port] {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $clock_port]
}
if {[llength $core_port]} {
  cbf_port_delays core_clk $core_period $data_inputs [all_outputs]
}
set frame_inputs [get_ports -quiet {i_frame_rst_n i_frame_valid i_frame_start i_frame_data*}]
if {[llength $frame_port] && [llength $frame_inputs]} {
  cbf_port_delays frame_clk $frame_period $frame_inputs {}
}

# Clock crossings. Every path between the two clocks goes through a Gray-coded
# pointer, a synchronizer or a bus held stable by a request and acknowledge, so we
# bound its delay by one core period to keep the Gray code's one-bit change and the
# handshake's settling time, and ignore hold across the crossing.
if {[llength $core_port] && [llength $frame_port]} {
  set_max_delay $core_period -from [get_clocks core_clk] -to [get_clocks frame_clk]
  set_max_delay $core_period -from [get_clocks frame_clk] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks frame_clk]
  set_false_path -hold -from [get_clocks frame_clk] -to [get_clocks core_clk]
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
