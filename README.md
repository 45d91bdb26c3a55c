# Medick-DEMUX

Medick-DEMUX is a read-sorting data mover for short-read sequencers. It takes
one 256-bit record beat per clock from the base caller, matches the dual index
reads against up to 4,096 samples at Hamming distance one, trims adapters,
tests each read against its sample's filter profile and writes every record
into per-sample chunks of host memory over AXI4. Per-byte parity runs from the
stream port to the AXI4 write data.

This is version 1.0 of the block. Its identification register reads
0x4D444B10, which is `MDK` in ASCII followed by major version 1 and minor
version 0.

```
 s_axis ──► mdk_ing ──► mdk_rbuf ───── read pass ─────► mdk_act ──► mdk_axw ──► m_axi
               │                                          ▲   │        ▲   │
               └──► mdk_prs ──► mdk_bcm ──► mdk_pair ─────┤   ▼        │   ▼
                         └────► mdk_adp ──────────────────┘  mdk_ctx ──┘  mdk_rng ──► irq
                                                             mdk_cnt ───────┘
 s_axil ──► mdk_csr (configuration, table windows, status, error log)
```

## Features

- AXI4-Stream record port with header, keep, length and tlast checks,
  malformed records dropped and counted, and resynchronization at tlast.
- Read structures of up to 8 template, index, UMI and skip segments.
- Barcode matching at Hamming distance one on four half-key tables with two
  mixes each, no-calls counted as mismatches, and ambiguity detection. The
  pair table resolves the barcode pair to a sample and profile.
- Adapter trimming with 32 start positions per beat, and profile tests of
  mean quality and no-calls over the first K bases and of trimmed length, with
  drop, flag and undetermined actions, cut or mask.
- Record rewrite: UMI bytes into the header, skip bases removed, trimmed bases
  cut or masked, compaction and padding, with parity carried per byte.
- Per-context chunks of 4, 16 or 64 KiB from a free ring with a 256-entry
  prefetch, completions only after every write response, 4 KiB burst splits,
  up to 256 bursts outstanding, and a 128-row write buffer that keeps
  1,024-byte records streaming.
- Six narrow counters per context with forwarding, half-range posts to the
  event ring, the drain command and the chunk flush.
- A 64-entry space-saving table of the most frequent undetermined index
  pairs, read through the table window.
- Completion and event rings with phase bits and coalesced interrupts.
- Odd parity on every byte from the stream port to the W channel and on
  every RAM and register file, with quarantine of a record before its
  commit and logging after it.
- Check bytes that restore one failed byte in the burst tracker entries and
  the ring entry store rows. The fields that set W lengths and match ring
  write responses are held in flops beside the manager's queues.
- A patrol scrub that checks every barcode, pair, context, counter, prefetch
  and tracker entry in spare RAM cycles.
- A write error response stops delivery at a record boundary until the
  resume command.
- Register groups that hold their value sit on integrated clock gates
  (`mdk_greg`), so held storage has no hold multiplexers and does not toggle.

## Documents

The documents are in `doc/`: the interface specification (`interface.rst`),
the microarchitecture (`design.rst`), the verification plan and its results
(`verification.rst`), the protocol models (`protocol_models.rst`) and the
design review (`design_review.rst`).

Every register is listed with its offset, access class, reset value and
fields in the Registers section of the interface specification, and the
fields of the error log, ring and table entries are in the sections that
name them. The host register header `sw/include/mdk_regs.h` gives software
the register offsets, the main field positions and the error sources. Where
two requests meet on one address or resource, the outcome is given in the
table of the Ordering and conflicts section, and the cases of the patrol
scrub and the space-saving table are also given in their own sections.

## Builds

| build | samples | barcodes per index read | record store | file list |
|---|---|---|---|---|
| full | 4,096 | 2,048 | 8 KiB | `rtl/full.f` |
| reduced | 256 | 128 | 2 KiB | `rtl/reduced.f` (`MDK_REDUCED`) |

`make synth` synthesizes the full build flat with the ASAP7 macros. The
reduced build shrinks only the RAMs, so its logic is still far past 40,000
cells, and `make pnr` runs it through the OpenROAD flow unit by unit
(`make pnr-<unit>` for one), from one `syn/config.mk` and one
`syn/constraints.sdc`. The glue that `mdk_top` adds between units is timed by the flat synthesis
only, and the assembled block is never laid out.

## Running the checks

The tools are Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`,
SymbiYosys with Yices, Icarus Verilog 13, GNU make, ccache, Python 3 with
NumPy, and the OpenROAD flow scripts with the ASAP7 platform. `FLOW_HOME`
must point to the flow scripts, with the platform in
`$FLOW_HOME/platforms/asap7`. Every flow target needs it, and so do
`make elab` and `make test-lib`, which read the platform's macro views.
Everything is built under `build/`.

The test command is `make ci`, or `bash .ci/run` on a fresh machine.
`.ci/run` installs the Debian packages `make`, `python3`, `python3-numpy` and
`ccache` with `apt-get` when they are missing, which needs root, stops when
any other tool is not on the path, and then calls
`make -j$(nproc) ci MDK_JOBS=1 TOP_JOBS=2`. `make ci` runs these targets:

| command | checks |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, with the waivers in `rtl/lint_waivers.vlt` |
| `make test` | unit testbenches, the reference model's self-tests, the top-level tests, the patrol scrub tests and the upset campaign |
| `make elab` | Yosys finds no latch other than the clock-gate model's, and no combinational loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage of `rtl/` and the test plan's cover points |
| `make formal` | SymbiYosys proofs of the manager and the ring unit at small sizes |
| `make mutants` | one-line faults, each applied to a copy of the tree and run against its unit's test |

Every testbench, unit and top level, is built once with coverage
instrumentation, and each run of `make test` also writes the data that
`make coverage` merges. `MDK_JOBS` and `TOP_JOBS` set the Verilator build
jobs of the unit benches and of the top-level bench (2 by default). Each
mutant is a make job of its own, built without coverage, and starts once its
unit's test has passed. Top-level runs that fail on the current RTL are
listed in `KNOWN_FAIL_RUNS` of `mk/top.mk` (campaign runs in
`CAMPAIGN_KNOWN_FAIL` of `mk/top_integrity.mk`), and cover points that no
test reaches yet in `dv/cover/known_unhit.txt`. Both are reported without
failing the run, and each is a known issue below.

A `.ci/run` on a clean clone of this tree (22 December 2026), with an empty
HOME, on this 8-core machine (`bash .ci/run`, so `make -j8`), passed in 22
minutes (1,341 seconds) while two unit layouts of 2 cores each ran beside it.
It merged coverage from 179 runs. An earlier tree limited to two cores (`taskset -c 0,1 bash .ci/run`, so
`make -j2`) passed in 71 minutes (4,241 seconds) with 8,418 CPU seconds.
Timed by phase on an earlier tree, the mutants took 3,178 CPU seconds, the
unit bench builds 2,126, formal 1,404, the top-level runs 1,227 and the
top-level build 591.

### Single tests

Each unit testbench has a target of its own: `test-lib` (RAM wrappers, clock
gate and FIFO), `test-model` (the reference model's self-tests), `test-ing`
(ingress and record store), `test-prs`, `test-adp`, `test-bcm`, `test-pair`,
`test-act`, `test-ctx`, `test-cnt`, `test-axw`, `test-rng` and `test-csr`.

A top-level run is a test kind and a seed, named `<kind>-<seed>`, from
`TOP_RUNS` and `THROUGHPUT_RUNS` in `mk/top.mk` or `SCRUB_RUNS` and
`CAMPAIGN_RUNS` in `mk/top_integrity.mk`. The testbench is built once, and
then any run is made by its log file:

```
make top-build
make build/top/logs/match-1.log
```

The second command has the reference model write the run's folder to
`build/tests/match-1` and plays it through the testbench. A run that passes
leaves its log, which ends in `TEST PASSED`. A run that fails prints the last
30 lines and keeps its output in `build/top/logs/match-1.log.run`. The stress
rerun of a folder, under heavy backpressure, is
`build/top/logs/stress-<kind>-<seed>.log`. The whole lists are run by
`make test-top`, `make test-throughput`, `make test-scrub` and
`make test-campaign`, and `make test-known` reports whether each known
failing run still fails.

From a clean clone on this shared machine, `make test-ing` took 2.5 minutes,
`make top-build` 12 minutes and the `match-1` run 23 seconds, folder
generation included.

### Synthesis, layout and models

Synthesis, layout, the netlist tests and the protocol models are kept out of
CI, because they take long or need tools that `.ci/run` does not check. Every
flow target needs `FLOW_HOME` and writes its runs under `build/`.

| command | action | needs |
|---|---|---|
| `make synth` | the full build synthesized flat, its SRAM bits, cells outside macros and setup slack after synthesis | `FLOW_HOME` |
| `make synth-units`, `make synth-unit-<unit>` | each unit synthesized alone, cells and flops against its budget | `FLOW_HOME` |
| `make pnr`, `make pnr-<unit>` | layout of the reduced build, one unit at a time, at both corners | `FLOW_HOME` and 2 cores per unit (`MDK_PNR_CORES`). `make pnr-mdk_cnt` took 2 hours 16 minutes and 10.2 GB at its peak. |
| `make io-paths`, `make io-paths-<unit>` | port path depths of every unit after synthesis | `FLOW_HOME` |
| `make gls` | the `match` test (seed 1) on the reduced build's synthesized netlist, in Verilator | `FLOW_HOME`, about 5 minutes with the synthesis |
| `make gls-reset` | the reduced netlist leaves reset from unknown state with known control outputs, in Icarus | `FLOW_HOME` |
| `make model` | the Murphi protocol models | Debian package `rumur` and a C compiler, about 8 minutes with 2 checker threads |

## Measured results

The test and coverage figures were measured by the `.ci/run` above on this
tree's RTL. The `make synth`, `make gls` and `make gls-reset` figures are
given with the tree they ran on.

| figure | target | measured | make target |
|---|---|---|---|
| ingress acceptance, 2x151+2x10 records, 4,096 samples, responses after 200 to 768 cycles | 97% | 100.00% (W busy 97.47%) | `make test-throughput` |
| ingress acceptance, 128-byte records | 95% | 99.77% (W busy 99.15%) | `make test-throughput` |
| ingress acceptance, 1,024-byte records | 97% | 100.00% (W busy 97.69%) | `make test-throughput` |
| ingress acceptance, record sizes from 128 to 1,024 bytes in blocks | 95% | 99.72% (W busy 96.99%) | `make test-throughput` |
| ingress acceptance, 128-byte records all to the undetermined context, 4 KiB chunks | 95% | 97.94% (W busy 98.11%) | `space_collide-1` in `make test-top` |
| single-bit upsets flagged under traffic over 8 runs, 16 RAM and register-file targets | 99.5% | 2,169 of 2,174 (99.77%) | `make test-campaign` |
| SRAM, full build | 1.6 Mbit | 1,594,816 bits in 89 macros (this tree) | `make synth` |
| standard cells outside macros, full build | 120,000 | 102,122 (this tree) | `make synth` |
| worst setup slack at 2.60 ns, slow corner, after synthesis (no wires, ideal clock) | 0 or more | +419.0 ps (this tree), register to register (adapter configuration to the adapter index stage) | `make synth` |
| release of the synchronized reset at the unit ports (`rst_sync_n`), full build after synthesis | 50 ps to 0.30 T (780 ps) | 53.0 to 124.9 ps (this tree), recovery slack +2,275.6 ps, removal slack +29.6 ps | `make synth` |
| line coverage of `rtl/`, unit and top-level tests | 90% | 738 of 738 points (100.0%) | `make coverage` |
| branch coverage of `rtl/` | 90% | 1,055 of 1,059 points (99.6%) | `make coverage` |
| test plan cover points hit | all | 79 of 80 (68 hit by unit runs), the rest listed below | `make coverage` |
| one top-level test (`match`, seed 1) on the reduced build's synthesized netlist | pass | pass on this tree, with 500 records, 2,500 memory words, 12 completions, 3 events and 258 counter rows as the model expects | `make gls` |
| control outputs of the synthesized netlist after reset from unknown state, in Icarus | known | 12 of 12 known in each of the 200 cycles after reset, on this tree | `make gls-reset` |
| formal proofs of the manager and ring unit | pass | pass, the ring unit's write-shape properties unbounded (k-induction) and the rest bounded at depths 12 to 18 | `make formal` |

Cells per unit, each unit of the full build synthesized on its own as the top
of its own run (`make synth-units` on this tree, one `make synth-unit-<unit>` per row),
against the budgets of the design chapter. Cells are counted outside macros.
The slack is the worst setup slack after synthesis at 2.60 ns in the slow
corner, with an ideal clock, the port delays, drive and load of the
constraints, and every net buffered as before placement. In every
unit the worst path starts or ends at a unit port. A unit alone keeps logic
that constants at its ports remove in the flat run, so the sum is above the
flat count. `make synth-units` fails while a unit is over its budget.

| unit | cells | flops | setup slack | budget |
|---|---|---|---|---|
| mdk_ing | 820 | 345 | +536.5 ps | 2,000 |
| mdk_rbuf | 2,784 | 486 | +380.6 ps | 4,000 |
| mdk_prs | 11,838 | 1,741 | +526.4 ps | 12,000 |
| mdk_adp | 9,784 | 619 | +517.3 ps | 10,000 |
| mdk_bcm | 7,655 | 641 | +133.4 ps | 7,500 |
| mdk_pair | 4,640 | 397 | +43.6 ps | 4,500 |
| mdk_act | 15,629 | 2,793 | +189.9 ps | 16,000 |
| mdk_ctx | 8,816 | 1,454 | +245.7 ps | 5,000 |
| mdk_cnt | 26,370 | 6,012 | +392.0 ps | 18,000 |
| mdk_axw | 7,662 | 1,823 | +243.2 ps | 7,500 |
| mdk_rng | 5,787 | 538 | +68.4 ps | 4,500 |
| mdk_csr | 11,108 | 2,663 | +66.2 ps | 12,000 |
| sum | 112,893 | 19,512 | | 103,000 |

Layout of the reduced build, unit by unit (`make pnr-<unit>`, both corners,
2.60 ns), with the constraints of this tree: a BUFx2 driver on every input,
3.898 fF on every output and 25 ps of clock uncertainty for setup and hold.
Every row was laid out from the RTL of this tree.

| unit | cells | nets routed | DRC | setup WC | hold WC | setup BC | hold BC | result |
|---|---|---|---|---|---|---|---|---|
| mdk_ing | 1,477 | 1,823 of 1,823 | 0 | +481.1 ps | +20.2 ps | +643.1 ps | +7.4 ps | pass |
| mdk_rbuf | 2,917 | 3,934 of 3,934 | 0 | +198.9 ps | +23.0 ps | +447.2 ps | +12.6 ps | pass |
| mdk_prs | 14,680 | 15,353 of 15,353 | 0 | +478.1 ps | +13.3 ps | +637.9 ps | +14.7 ps | pass |
| mdk_adp | 10,268 | 11,440 of 11,440 | 0 | +313.6 ps | +21.7 ps | +661.1 ps | +15.8 ps | pass |
| mdk_bcm | 6,135 | 7,061 of 7,061 | 0 | +37.5 ps | +39.6 ps | +278.5 ps | +4.5 ps | pass |
| mdk_pair | 2,900 | 3,549 of 3,549 | 0 | +130.5 ps | +24.9 ps | +358.0 ps | +13.0 ps | pass |
| mdk_act | 17,611 | 19,055 of 19,055 | 0 | +23.6 ps | +17.7 ps | +413.9 ps | +12.8 ps | pass |
| mdk_ctx | 9,783 | 11,353 of 11,353 | 0 | +161.0 ps | +22.9 ps | +467.1 ps | +7.8 ps | pass |
| mdk_cnt | 28,691 | 29,313 of 29,313 | 0 | +196.2 ps | +42.7 ps | +488.6 ps | +12.0 ps | pass |
| mdk_axw | 12,519 | 15,622 of 15,622 | 0 | +138.8 ps | +36.7 ps | +486.7 ps | -8.4 ps | fails hold at BC |
| mdk_rng | 6,579 | 7,623 of 7,623 | 0 | +50.5 ps | +23.2 ps | +322.2 ps | +11.2 ps | pass |
| mdk_csr | 16,408 | 19,234 of 19,234 | 0 | +19.7 ps | +31.3 ps | +144.0 ps | +4.4 ps | pass |

`make gls` runs the top-level bench in Verilator on the flat netlist that the
flow synthesizes from the reduced build, and `make gls-reset` runs the same
netlist in Icarus from unknown state. On this shared machine the last
`make gls` took 5 minutes in all, with two layouts running beside it. Nearly all of it went to the synthesis and
the Verilator build of the netlist, and the test itself runs in seconds.

## Known issues

| issue | what it is, why it stays and what it costs |
|---|---|
| unit budgets | `make synth-units` puts six units over their own cell budgets (mdk_cnt by 8,370 cells, mdk_ctx by 3,816, mdk_rng by 1,287, mdk_axw by 162, mdk_bcm by 155 and mdk_pair by 140), while the flat build stays at 102,122 of its 120,000 cells, so the cost is area only. Most of it is the space-saving table, which keeps every key, count and valid bit with parity in flops (about 5,000 of the counter unit's 6,011 flops) and compares all 64 keys at once, so that every update decides in one cycle and every field it uses is checked. A variant that checked fewer fields saved about 5,700 cells but let an upset key change a decision before any check saw it. Most of the rest is the ring unit's completion queue and check bytes, the manager's queue fields in flops and the context unit's select among its 32 macros (design chapter, area sections). |
| SRAM margin | The full build holds 1,594,816 bits of SRAM (`make synth`), 5,184 bits under the 1.6 Mbit limit, with the register files of the ring unit, the manager's queues and flag stores and the prefetch marks. They stay because they hold the parity-checked state of those units. Any later RAM of more than about 5 kbit breaks the limit. |
| layout | mdk_axw fails hold at the fast corner by 8.4 ps (`make pnr-mdk_axw`, hold margin 15 ps), on the paths from the write error address register to `axw_werr_addr`, whose flops sit on a clock branch about 31 ps earlier than the register pin that the output delays refer to. Repair to a margin of 20 ps stops at the limit of 20 percent added buffers in clock tree synthesis, and repair to zero leaves -15.8 ps. A fix needs that register moved to the reference pin's branch or the outputs' hold delay changed, and a new layout. Every other unit passes. mdk_top is never laid out, so the wires between units and the skew between unit clock trees are budgeted (3.898 fF, 25 ps) but not shown. |
| hold before placement | `make synth` reports -22.0 ps of hold slack at the write address of a register file macro in the rewrite unit's key queue, and `make synth-units` from -20.4 ps (mdk_act, the same macro) to +7.0 ps, the negative ones all at macro inputs. The macros' 50 ps hold time and the 25 ps clock uncertainty meet a flop output with an ideal clock and no hold repair, which only the layout does. Every layout of the table above checks hold with the clock tree built and passes, so it costs nothing after layout. |
| formal depth | the ring unit's write-shape properties are proved unbounded by k-induction. Its data, order and progress properties, the invariants that tie its queues, response order and entry store to the harness's model, and every manager property stay bounded (depths 12 to 18 at 4 tracker entries), because with the invariants the one-step induction of the completion task did not finish in 45 minutes. The verification chapter argues each bound by the step at which each task first reaches each sequence. No task fills a 4-entry completion ring, and the mixed task writes no entry of a second ring pass, so a fault that shows only there is left to the simulation tests. |
| unhit cover points | 1 of 80 cover points is never hit (`dv/cover/known_unhit.txt`), the ring unit's completion-ring write FIFO full. `cpl_queue_fill` fills the ring unit's 16-entry completion queue, but no more than 9 completion-ring writes were ever in flight, because 16 queued entries span at most 9 ring beats with one write per beat, so the point appears unreachable. No test shows that FIFO working when full. |
| campaign misses | 5 of 2,174 upsets went unflagged. Four are in header lanes 12 to 14 of write buffer rows, which the read stage replaces with fresh values, so the stored bytes never reach host memory (verification chapter, Upset campaign). One is in a response flag store row that the reader never came back to before the run ended, so the stored bit was never used. They stay in the count because the bench draws bits from the whole row and ends where it ends, and they cost nothing. No run found a changed record in host memory without a flag. |
| three upsets on one record's flag | Three upsets can leave a changed record in host memory that no trusted flag names. It needs a write buffer upset in a record whose chunk completes after the failed burst, so that the burst's data parity event is the chunk's only flag, and then two upsets in different bytes of that event's ring entry store row before the row is read. The row's check byte restores one failed byte but not two, so the event reaches the host with its entry parity flag set. The host learns that an error occurred but not which chunk holds the changed record, and must treat the chunks written around that event as suspect. `ring_store_pair` places two upsets in different bytes of one event's ring store row and checks that the event leaves with its entry parity flag. |
| testbench drive rule | Every bench drives block inputs with nonblocking assignments, because a gated register misses a blocking write at the clock edge, but no check enforces the rule (design review). A bench change that breaks it can make a gated register miss its stimulus, so that a test no longer drives what it claims to. |
| drain cut | The `drain_posts` runs accept every point at which the drain may read the undetermined row while that context's records keep arriving, but in all three seeds the drain reads it after the last of them, so only that cut is checked. A fault that appears only when the drain reads the row between two of its records could pass these runs. |
| scrub logging load | A bad bucket or prefetch row is logged again on every pass while another index of the same RAM is also bad, because each scrub remembers only its last finding. Under many upsets the scrub then fills the 16-entry error log, and later reports are counted only as overflow, so the host loses their source and index. |
| counter finding and a full event ring | A counter scrub finding holds the commit of later records while the event ring is full, as the specification states, because the suspect post must stay ahead of any later post. Records wait, and the stream port backs up, until the host frees an event entry. Nothing is lost, and the wait ends as soon as the host takes an event. |
| mixed-size throughput | The mixed-size throughput run changes the record size in blocks, with the run bit cleared and the read structure rewritten between blocks, because the read structure can change only while idle. The pauses are left out of its 99.72% figure, so the figure shows the rate within each block. |
| reset sweep | After reset the context sweep clears one row per cycle and takes 4,096 cycles, within the 4,200 that the specification gives for all sweeps. The stream port is not ready until the sweeps end, about 11 microseconds at 384 MHz after every reset. |
| small free ring | A free ring of 2 entries gives the prefetch 130 places (128 in its FIFO and 2 staged) instead of 258, because each entry keeps to the FIFO bank of its 8-byte lane and such a ring uses only two of the four lanes. With such a ring the block holds at most 130 free chunks ahead of need. |
| ring pairing | Two ring entries share a beat only when the ring base is 32-byte aligned. A completion or event ring whose base lies 16 bytes past a 32-byte boundary is written one entry per beat, which takes twice the ring writes. |
| surviving mutants | M44 (the write buffer's room figure made 64 rows pessimistic) survives `test-act` and is waived, because only `make test-throughput` catches it (77.11% acceptance with 1,024-byte records, on a copy run by hand), and that target needs the top-level build, which the mutant run does not use. M35 (a commit stage that loads while held or empty) is waived without a tool proof, because records and context scrub findings enter commit at least 4 cycles apart (`dv/mutants/known_survivors.tsv`). CI would not notice a change like either of them, and M17 and M32 apply the same fault to the same line, so the 31 rows hold 30 distinct faults. |
