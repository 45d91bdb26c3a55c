[tasks]
data wdata
data_cover wdata
flow cut
flow_cover cut

[options]
data: mode bmc
data: depth 13
data_cover: mode cover
data_cover: depth 13
flow: mode bmc
flow: depth 16
flow_cover: mode cover
flow_cover: depth 14

[engines]
data: smtbmc yices
flow: abc bmc3
data_cover: smtbmc yices
flow_cover: smtbmc yices

[script]
wdata: read_slang -D SYNTHESIS -D MDK_ENABLE_VIEW -D MDK_FORMAL -D MDK_CHECK_DATA -I . \
wdata:   --top mdk_axw_formal mdk_clk_gate.v mdk_greg.v mdk_fifo.v mdk_ram_1r1w.v mdk_byte_restore.v \
wdata:   mdk_reg_array.v mdk_axw_flags.v mdk_axw_iss.v mdk_axw_wr.v mdk_axw_trk.v mdk_axw_rd.v mdk_axw.v mdk_axw_formal.sv
cut: read_slang -D SYNTHESIS -D MDK_ENABLE_VIEW -D MDK_FORMAL -I . \
cut:   --top mdk_axw_formal mdk_clk_gate.v mdk_greg.v mdk_fifo.v mdk_ram_1r1w.v mdk_byte_restore.v \
cut:   mdk_reg_array.v mdk_axw_flags.v mdk_axw_iss.v mdk_axw_wr.v mdk_axw_trk.v mdk_axw_rd.v mdk_axw.v mdk_axw_formal.sv
prep -top mdk_axw_formal
select -assert-none t:mdk_clk_gate t:$dlatch t:$adlatch t:$dlatchsr
# The flow checks read no write data, so the write buffer contents are cut
# free. That also lets every W beat carry a parity error.
cut: cutpoint mdk_axw_formal/u_dut.u_wr.u_wb_ram.mem
# Any ring write queue row, failed or not, must leave every ring write
# answered by its own response.
cut: cutpoint mdk_axw_formal/u_dut.u_trk.u_ring_ram.mem

[files]
rtl/lib/mdk_clk_gate.v
rtl/lib/mdk_greg.v
rtl/lib/mdk_fifo.v
rtl/lib/mdk_ram_1r1w.v
rtl/lib/mdk_byte_restore.v
rtl/lib/mdk_reg_array.v
rtl/mdk_axw_flags.v
rtl/mdk_axw_iss.v
rtl/mdk_axw_wr.v
rtl/mdk_axw_trk.v
rtl/mdk_axw_rd.v
rtl/mdk_axw.v
rtl/include/mdk_build.vh
rtl/include/mdk_record.vh
rtl/include/mdk_table.vh
rtl/include/mdk_ring.vh
rtl/include/mdk_iface.vh
rtl/include/mdk_ram_model.vh
rtl/include/mdk_ram_read_mux.vh
dv/formal/mdk_axw_formal.sv
