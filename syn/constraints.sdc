current_design mdk_top

# clock, in picoseconds
set clk_period 2600
create_clock -name clk -period $clk_period [get_ports clk]

# Every other port is taken to be registered on the far side, with a quarter
# of the period spent outside the block.
set io_max [expr {$clk_period * 0.25}]
set io_min 50

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# rst_n only reaches the reset synchronizer, whose flops are cleared
# asynchronously, so its arrival time has no meaning.
set_false_path -from [get_ports rst_n]
