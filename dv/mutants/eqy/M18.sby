[options]
mode prove
depth 4

[engines]
smtbmc

[script]
read_slang -I . -D SYNTHESIS -D MDK_ENABLE_VIEW mdk_clk_gate.v mdk_greg.v mdk_fifo.v mdk_ram_1r1w.v mdk_axw_wr.v M18_check.sv --top mdk_axw_wr
prep -top mdk_axw_wr

[files]
rtl/include/mdk_build.vh
rtl/include/mdk_record.vh
rtl/include/mdk_table.vh
rtl/include/mdk_ring.vh
rtl/include/mdk_iface.vh
rtl/include/mdk_ram_model.vh
rtl/lib/mdk_clk_gate.v
rtl/lib/mdk_greg.v
rtl/lib/mdk_fifo.v
rtl/lib/mdk_ram_1r1w.v
rtl/mdk_axw_wr.v
dv/mutants/eqy/M18_check.sv
