`verilator_config
// every module includes the shared constant files whole and uses a few of them
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'MDK_*"
