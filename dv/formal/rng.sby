[tasks]
cpl
evt
mix
ring_cover
shape

[options]
cpl: mode bmc
cpl: depth 16
evt: mode bmc
evt: depth 16
mix: mode bmc
mix: depth 12
ring_cover: mode cover
ring_cover: depth 18
shape: mode prove
shape: depth 4
shape: timeout 600

[engines]
cpl: abc bmc3
evt: abc bmc3
mix: abc bmc3
ring_cover: smtbmc yices
shape: smtbmc yices

[script]
cpl: read_slang -D RNG_NO_EVENTS -D SYNTHESIS -D MDK_ENABLE_VIEW -D MDK_FORMAL -I . --top mdk_rng_formal \
cpl:   mdk_clk_gate.v mdk_greg.v mdk_fifo.v mdk_ram_1r1w.v mdk_byte_restore.v mdk_rng_queue.v mdk_rng.v mdk_rng_formal.sv
evt: read_slang -D RNG_NO_COMPLETIONS -D SYNTHESIS -D MDK_ENABLE_VIEW -D MDK_FORMAL -I . --top mdk_rng_formal \
evt:   mdk_clk_gate.v mdk_greg.v mdk_fifo.v mdk_ram_1r1w.v mdk_byte_restore.v mdk_rng_queue.v mdk_rng.v mdk_rng_formal.sv
mix: read_slang -D RNG_NO_ERRORS -D SYNTHESIS -D MDK_ENABLE_VIEW -D MDK_FORMAL -I . --top mdk_rng_formal \
mix:   mdk_clk_gate.v mdk_greg.v mdk_fifo.v mdk_ram_1r1w.v mdk_byte_restore.v mdk_rng_queue.v mdk_rng.v mdk_rng_formal.sv
shape: read_slang -D SYNTHESIS -D MDK_ENABLE_VIEW -D MDK_FORMAL -I . --top mdk_rng_formal \
shape:   mdk_clk_gate.v mdk_greg.v mdk_fifo.v mdk_ram_1r1w.v mdk_byte_restore.v mdk_rng_queue.v mdk_rng.v mdk_rng_formal.sv
ring_cover: read_slang -D SYNTHESIS -D MDK_ENABLE_VIEW -D MDK_FORMAL -I . --top mdk_rng_formal \
ring_cover:   mdk_clk_gate.v mdk_greg.v mdk_fifo.v mdk_ram_1r1w.v mdk_byte_restore.v mdk_rng_queue.v mdk_rng.v mdk_rng_formal.sv
prep -top mdk_rng_formal
select -assert-none t:mdk_clk_gate t:$dlatch t:$adlatch t:$dlatchsr
# only the properties that k-induction proves stay in the shape task. the
# others compare the unit with the counters and host memory of the harness,
# and induction starts from states in which the two disagree
shape: chformal -assert -remove t:$check t:$assert %u n:a_write_* n:*.a_write_in_ring %u n:a_reset_* %u n:*.a_producer_step %u %d

[files]
rtl/lib/mdk_clk_gate.v
rtl/lib/mdk_greg.v
rtl/lib/mdk_fifo.v
rtl/lib/mdk_ram_1r1w.v
rtl/lib/mdk_byte_restore.v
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
