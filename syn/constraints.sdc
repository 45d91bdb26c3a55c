# clock, in picoseconds
set clk_period 2600
create_clock -name clk -period $clk_period [get_ports clk]

# port budget
# One budget serves the block ports and every unit port. A unit port is split
# between the two units: 30 percent of the period for the register-to-output
# path of the driver, 70 percent for the input-to-register path of the
# receiver. The two shares add up to one period, so a path that is
# combinational from input to output has no time left and fails.
set share_driver 0.30
set share_config 0.10
set io_min 50

# Ports named csr_* carry registers of mdk_csr. Their driver is given 10
# percent, which leaves the receiver time to pass a register value on to an
# output (table window select, ring size).
set data_inputs {}
set config_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[string match csr_* [get_full_name $port]]} {
    lappend config_inputs $port
  } else {
    lappend data_inputs $port
  }
}
set data_outputs {}
set config_outputs {}
foreach port [all_outputs] {
  if {[string match csr_* [get_full_name $port]]} {
    lappend config_outputs $port
  } else {
    lappend data_outputs $port
  }
}

# Port delays are taken from the clock at a register of the design, not at the
# clk port. The register on the far side of a unit port hangs on the same tree,
# so its own insertion delay is not counted against the hold margin here.
set reference_pin {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[get_full_name [get_nets -of_objects $pin]] == "clk"} {
    set reference_pin $pin
    break
  }
}
set reference [list -clock clk -reference_pin $reference_pin]

proc constrain_inputs {ports share reference io_min clk_period} {
  if {[llength $ports] == 0} {
    return
  }
  set_input_delay -max [expr {$clk_period * $share}] {*}$reference $ports
  set_input_delay -min $io_min {*}$reference $ports
}

# port drive and load
# Every unit input is driven as by the platform's BUFx2 and every output carries
# the platform's 3.898 fF, the figures that synthesis also assumes, so the wire
# and pins between two units are charged to both of them.
set port_driver BUFx2_ASAP7_75t_R
set port_load 3.898
set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# clock uncertainty
# Each unit is laid out with a clock tree of its own. The uncertainty is the
# skew that the assembled block may have between the register clock pins of two
# units, and it is charged to setup and hold of every path.
set clock_skew 25
set_clock_uncertainty -setup $clock_skew [get_clocks clk]
set_clock_uncertainty -hold $clock_skew [get_clocks clk]

# A path between two units is checked at both ends, so the skew is taken back
# out of the output delays and charged once, at the receiver. The negative
# minimum asks every output to hold at least io_min past the edge, which is
# what the minimum input delay of the next unit assumes.
proc constrain_outputs {ports share reference io_min clk_period clock_skew} {
  if {[llength $ports] == 0} {
    return
  }
  set_output_delay -max [expr {$clk_period * (1.0 - $share) - $clock_skew}] {*}$reference $ports
  set_output_delay -min [expr {$clock_skew - $io_min}] {*}$reference $ports
}

constrain_inputs $data_inputs $share_driver $reference $io_min $clk_period
constrain_inputs $config_inputs $share_config $reference $io_min $clk_period
constrain_outputs $data_outputs $share_driver $reference $io_min $clk_period $clock_skew
constrain_outputs $config_outputs $share_config $reference $io_min $clk_period $clock_skew

# reset synchronizer
# rst_n is asynchronous only where it clears the synchronizer flops. Into a unit
# it is the synchronized reset, released on a clock edge, and is timed like data.
set reset_sync_cells [get_cells -quiet -hierarchical *u_rst_sync*]
if {[llength $reset_sync_cells] > 0} {
  set_false_path -from [get_ports rst_n] -to $reset_sync_cells
}
