source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# buffering
# Synthesis leaves the reset net unbuffered, with thousands of reset pins and
# the test enables of the clock gates on one gate or port, far outside the
# Liberty tables. The netlist is therefore buffered here as the layout buffers it
# around placement, without wires: the mapper's buffers are removed, the ports
# buffered and every net buffered by load. All paths are timed after it.
set_dont_use $::env(DONT_USE_CELLS)
remove_buffers
buffer_ports
repair_design -pre_placement

# data paths
report_checks -path_group clk -path_delay max -fields {fanout} -digits 1
report_checks -path_group clk -path_delay min -fields {fanout} -digits 1
report_checks -path_group clk -path_delay min_max -format slack_only -digits 1

# reset release
set sta_recovery_removal_checks_enabled 1
report_checks -path_group asynchronous -path_delay max -fields {fanout} -digits 1
report_checks -path_group asynchronous -path_delay min -fields {fanout} -digits 1

set ends [find_timing_paths -path_group asynchronous -path_delay max]
if {[llength $ends] == 0} {
  error "no recovery check on any asynchronous reset pin"
}
set recovery_slack [sta::time_sta_ui [[lindex $ends 0] slack]]
set ends [find_timing_paths -path_group asynchronous -path_delay min]
if {[llength $ends] == 0} {
  error "no removal check on any asynchronous reset pin"
}
set removal_slack [sta::time_sta_ui [[lindex $ends 0] slack]]
puts [format "reset recovery slack %.1f ps, removal slack %.1f ps" $recovery_slack $removal_slack]

# unit port budget
# Every unit run takes the release of its reset between 50 ps and 30 percent of
# the period after the clock, as for any other data input. In the flat netlist
# the unit ports are the net rst_sync_n, and its rising edge is the release.
if {[llength [get_cells -quiet u_rst_sync*]] > 0} {
  set reset_net [get_nets -quiet rst_sync_n]
  if {[llength $reset_net] == 0} {
    error "no net rst_sync_n after the reset synchronizer"
  }
  set earliest_budget 50.0
  set latest_budget [expr {0.30 * [get_property [get_clocks clk] period]}]
  set boundary [get_pins -of_objects $reset_net -filter "direction == output"]
  set earliest [get_property $boundary arrival_min_rise]
  set latest [get_property $boundary arrival_max_rise]
  set verdict missed
  if {$earliest >= $earliest_budget && $latest <= $latest_budget} {
    set verdict met
  }
  puts [format "reset release at the unit ports %.1f ps to %.1f ps, budget %.1f ps to %.1f ps, %s" \
    $earliest $latest $earliest_budget $latest_budget $verdict]
  if {$verdict != "met"} {
    error "reset release outside the unit port budget"
  }
}
