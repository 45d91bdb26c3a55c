[tasks]
ring
ring_cover

[options]
ring: mode bmc
ring: depth 22
ring_cover: mode cover
ring_cover: depth 22

[engines]
ring: abc bmc3
ring_cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D MDK_ENABLE_VIEW -D MDK_FORMAL -I . --top mdk_rng_formal \
  mdk_clk_gate.v mdk_greg.v mdk_fifo.v mdk_ram_1r1w.v mdk_rng_queue.v mdk_rng.v mdk_rng_formal.sv
prep -top mdk_rng_formal
select -assert-none t:mdk_clk_gate t:$dlatch t:$adlatch t:$dlatchsr

[files]
rtl/lib/mdk_clk_gate.v
rtl/lib/mdk_greg.v
rtl/lib/mdk_fifo.v
rtl/lib/mdk_ram_1r1w.v
rtl/mdk_rng_queue.v
rtl/mdk_rng.v
rtl/include/mdk_build.vh
rtl/include/mdk_record.vh
rtl/include/mdk_table.vh
rtl/include/mdk_ring.vh
rtl/include/mdk_iface.vh
rtl/include/mdk_ram_model.vh
rtl/include/mdk_ram_read_mux.vh
dv/formal/mdk_rng_formal.sv
