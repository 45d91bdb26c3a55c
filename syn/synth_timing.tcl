source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# The reset tree is not buffered before placement, so only the data paths of
# the clk group are reported here.
report_checks -path_group clk -path_delay max -fields {fanout} -digits 1
report_checks -path_group clk -path_delay min -fields {fanout} -digits 1
report_checks -path_group clk -path_delay min_max -format slack_only -digits 1
