source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Port delays are zeroed so that each arrival is the unit's own share. The reset
# tree is not buffered yet, so rst_n is left out.
set inputs [lsearch -all -inline -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set outputs [all_outputs]
set_input_delay 0 -clock clk $inputs
set_output_delay 0 -clock clk $outputs
set registers [all_registers -edge_triggered -data_pins]

proc worst_arrival {label arguments {skip_ports 0}} {
  set ends {}
  foreach end [find_timing_paths {*}$arguments -path_delay max -corner WC -group_path_count 1000 \
    -endpoint_path_count 1 -unique_paths_to_endpoint] {
    if {!$skip_ports || ![[get_property $end startpoint] is_top_level_port]} {
      lappend ends $end
    }
  }
  if {[llength $ends] == 0} {
    puts [format "%-18s none" $label]
    return
  }
  set worst [lindex $ends 0]
  foreach end $ends {
    if {[$end data_arrival_time] > [$worst data_arrival_time]} {
      set worst $end
    }
  }
  puts [format "%-18s %7.1f ps  %s -> %s" $label [sta::time_sta_ui [$worst data_arrival_time]] \
    [get_full_name [get_property $worst startpoint]] [get_full_name [get_property $worst endpoint]]]
}

set data_inputs {}
set config_inputs {}
foreach port $inputs {
  if {[string match csr_* [get_full_name $port]]} {
    lappend config_inputs $port
  } else {
    lappend data_inputs $port
  }
}

puts "io paths of $::env(DESIGN_NAME)"
if {[llength $data_inputs] > 0} {
  worst_arrival input_to_output [list -from $data_inputs -to $outputs]
}
if {[llength $config_inputs] > 0} {
  worst_arrival config_to_output [list -from $config_inputs -to $outputs]
}
worst_arrival input_to_register [list -from $inputs -to $registers]

# An input path would hide the register paths to the same output.
set_input_delay -10000 -clock clk $inputs
worst_arrival register_to_output [list -to $outputs] 1
