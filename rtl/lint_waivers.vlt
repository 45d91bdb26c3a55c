`verilator_config
// every module includes the shared constant files whole and uses a few of them
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'MDK_*"
// the clock gate's enable latch is the one intended latch of the design
lint_off -rule LATCH -file "*rtl/lib/mdk_clk_gate.v"
