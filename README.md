# Medick-DEMUX

Medick-DEMUX is a read-sorting data mover for short-read sequencers. It takes
one 256-bit record beat per clock from the base caller, matches the dual index
reads against up to 4,096 samples at Hamming distance one, trims adapters,
tests each read against its sample's filter profile and writes every record
into per-sample chunks of host memory over AXI4. Per-byte parity runs from the
stream port to the AXI4 write data.

```
 s_axis ──► mdk_ing ──► mdk_rbuf ───────────── read pass ──► mdk_act ──► mdk_axw ──► m_axi
               │                                   ▲            │   ▲       │
               ├──► mdk_prs ──► mdk_bcm ──► mdk_pair ┘            ▼   │       ▼
               │        └────► mdk_adp ──────────────┘        mdk_ctx ─┘   mdk_rng ──► irq
               │                                               mdk_cnt ──────┘
 s_axil ──► mdk_csr (configuration, table windows, status, error log)
```

The specification is `doc/interface.rst`, the unit structure `doc/design.rst`,
the verification plan `doc/verification.rst`, the protocol models
`doc/protocol_models.rst` and the design review `doc/design_review.rst`. The
host register header is `sw/include/mdk_regs.h`.

## Builds

| build | samples | barcodes per index read | record store | file list |
|---|---|---|---|---|
| full | 4,096 | 2,048 | 8 KiB | `rtl/full.f` |
| reduced | 256 | 128 | 2 KiB | `rtl/reduced.f` (`MDK_REDUCED`) |

`make synth` synthesizes the full build flat with the ASAP7 macros. The
reduced build shrinks only the RAMs, so its logic is still far past 40,000
cells, and `make pnr` runs it through the OpenROAD flow unit by unit
(`make pnr-<unit>` for one), from one `syn/config.mk` and one
`syn/constraints.sdc`. The glue that `mdk_top` adds between units is checked
by the flat synthesis only.

## Running the checks

The test command is `make ci`. It runs `lint` (Verilator `-Wall` and slang on
both builds, waivers in `rtl/lint_waivers.vlt`), `test` (unit testbenches, the
reference model's self-tests, the top-level tests, the patrol scrub tests and
the upset campaign), `elab` (Yosys finds no latch other than the clock-gate
model's, no combinational loop, undriven or multiply driven net), `coverage`
(line and branch coverage of `rtl/` and the test plan's cover points),
`formal` (SymbiYosys proofs of the manager and the ring unit at small sizes)
and `mutants` (deliberate one-line faults, each run against its unit's test on
a copy of the tree). Every testbench, unit and top level, is built once with
coverage instrumentation, and each run of `make test` also writes the data
that `coverage` merges. `.ci/run` installs what the checks need and calls
`make -j$(nproc) ci MDK_JOBS=1 TOP_JOBS=2`, so every Verilator build takes one
thread except the top-level build, which takes two. Each mutant is a make job
of its own, built without coverage, and starts once its unit's test has
passed.
Top-level runs that fail on the current RTL are listed in
`KNOWN_FAIL_RUNS` of `mk/top.mk` (campaign runs in `CAMPAIGN_KNOWN_FAIL` of
`mk/top_integrity.mk`), and cover points that no test reaches yet in
`dv/cover/known_unhit.txt`. Both are reported without failing the run, and
each is a known issue below.

Synthesis, layout, the netlist tests and the protocol models are kept out of
CI, because they take long or need tools that `.ci/run` does not check. Every
flow target needs `FLOW_HOME` set to the OpenROAD flow scripts, with the ASAP7
platform in `$FLOW_HOME/platforms/asap7`, and writes its runs under `build/`.

| command | action | needs |
|---|---|---|
| `make synth` | the full build synthesized flat, its SRAM bits, cells outside macros and setup slack after synthesis | `FLOW_HOME` |
| `make synth-units`, `make synth-unit-<unit>` | each unit synthesized alone, cells and flops against its budget | `FLOW_HOME` |
| `make pnr`, `make pnr-<unit>` | layout of the reduced build, one unit at a time, at both corners | `FLOW_HOME` and 2 cores per unit (`MDK_PNR_CORES`). `make pnr-mdk_bcm` took 2 hours 20 minutes and 6.5 GB at its peak. |
| `make io-paths` | port path depths of every unit after synthesis | `FLOW_HOME` |
| `make gls` | the `match` test (seed 1) on the reduced build's synthesized netlist, in Verilator | `FLOW_HOME`, about 7 minutes |
| `make gls-reset` | the reduced netlist leaves reset from unknown state with known control outputs, in Icarus | `FLOW_HOME` |
| `make model` | the Murphi protocol models | Debian package `rumur` and a C compiler, about 8 minutes with 2 checker threads |

A `.ci/run` on a clean clone of this tree (21 December 2026), with an empty
HOME, on this 8-core machine (`bash .ci/run`, so `make -j8`), passed in
32 minutes (1,915 seconds) and used 9,124 CPU seconds, while two unit
layouts ran beside it on four of the cores. It merged coverage from 159 runs.

A second clean clone of this tree, limited to two cores
(`taskset -c 0,1 bash .ci/run`, so `make -j2`), passed in 71 minutes
(4,241 seconds) with 8,418 CPU seconds, while layouts ran on other cores. A run of the same day's earlier tree
with every make recipe timed through a wrapper shell gave the split by phase
(9,068 CPU seconds in all). The mutants took 3,178 CPU seconds, the unit
bench builds 2,126, formal 1,404, the top-level runs 1,227 and the top-level
build 591.

Tools: Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, SymbiYosys
with Yices, Icarus Verilog 13, GNU make, ccache, Python 3 with NumPy, and the
OpenROAD flow with the ASAP7 platform (`FLOW_HOME`). `make elab` and
`make test-lib` read the platform's macro views, so `make ci` needs
`FLOW_HOME` as well. `.ci/run` installs the Debian packages `make`,
`python3`, `python3-numpy` and `ccache` with `apt-get` when they are missing,
which needs root, and stops when any other tool is not on the path.

### Single tests

Each unit testbench has a target of its own: `test-lib` (RAM wrappers, clock
gate and FIFO), `test-model` (the reference model's self-tests), `test-ing`,
`test-prs`, `test-adp`, `test-bcm`, `test-pair`, `test-act`, `test-ctx`,
`test-cnt`, `test-axw`, `test-rng` and `test-csr`. `MDK_JOBS` and
`TOP_JOBS` set the Verilator build jobs of the unit benches and of the
top-level bench (2 by default).

A top-level run is a test kind and a seed, named `<kind>-<seed>`, from
`TOP_RUNS` and `THROUGHPUT_RUNS` in `mk/top.mk` or `SCRUB_RUNS` and
`CAMPAIGN_RUNS` in `mk/top_integrity.mk`. The testbench is built once:

```
make top-build
make build/top/logs/match-1.log
```

The second command has the reference model write the run's folder to
`build/tests/match-1` and plays it through the testbench. A run that passes
leaves its log, which ends in `TEST PASSED`. A run that fails prints the last
30 lines and keeps its output in `build/top/logs/match-1.log.run`. The stress
rerun of a folder is `build/top/logs/stress-<kind>-<seed>.log`. The whole
lists are run by `make test-top`, `make test-throughput`, `make test-scrub` and
`make test-campaign`.

From a clean clone on this shared machine, `make test-ing` took 2.5 minutes,
`make top-build` 12 minutes and the `match-1` run 23 seconds,
folder generation included.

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
- Parity on every RAM and register file, with quarantine before commit and
  logging after it, restoring check bytes in the tracker entries and the ring
  entry store rows, the fields that set W lengths and match ring write
  responses held in flops beside the manager's queues, and a
  patrol scrub that checks every barcode, pair, context, counter, prefetch and
  tracker entry in spare RAM cycles.
- A write error response stops delivery at a record boundary until the
  resume command.
- Register groups that hold their value sit on integrated clock gates
  (`mdk_greg`), so held storage has no hold multiplexers and does not toggle.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| ingress acceptance, 2x151+2x10 records, 4,096 samples, responses after 200 to 768 cycles | 97% | 100.00% (W busy 97.47%) | `make test-throughput` |
| ingress acceptance, 128-byte records | 95% | 99.77% (W busy 99.15%) | `make test-throughput` |
| ingress acceptance, 1,024-byte records | 97% | 100.00% (W busy 97.69%) | `make test-throughput` |
| ingress acceptance, record sizes from 128 to 1,024 bytes in blocks | 95% | 99.72% (W busy 96.99%) | `make test-throughput` |
| ingress acceptance, 128-byte records all to the undetermined context, 4 KiB chunks | 95% | 97.94% (W busy 98.11%) | `space_collide-1` in `make test-top` |
| single-bit upsets flagged under traffic over 8 runs, 16 RAM and register-file targets | 99.5% | 2,226 of 2,229 (99.87%) | `make test-campaign` |
| SRAM, full build | 1.6 Mbit | 1,594,816 bits in 89 macros | `make synth` |
| standard cells outside macros, full build | 120,000 | 102,642 | `make synth` |
| worst setup slack at 2.60 ns, slow corner, after synthesis (no wires, ideal clock) | 0 or more | +406.1 ps, register to register (adapter configuration to the adapter index stage) | `make synth` |
| line coverage of `rtl/`, unit and top-level tests | 90% | 745 of 745 points (100.0%) | `make coverage` |
| branch coverage of `rtl/` | 90% | 1,041 of 1,045 points (99.6%) | `make coverage` |
| test plan cover points hit | all | 77 of 80, the rest listed below | `make coverage` |
| one top-level test (`match`, seed 1) on the reduced build's synthesized netlist | pass | pass: 500 records, 2,500 memory words, 12 completions, 3 events and 258 counter rows as the model expects | `make gls` |
| control outputs of the synthesized netlist after reset from unknown state, in Icarus | known | 12 of 12 known in each of the 200 cycles after reset | `make gls-reset` |
| formal proofs of the manager and ring unit | pass | pass, the ring unit's write-shape properties unbounded (k-induction) and the rest bounded at depths 12 to 18 | `make formal` |

Cells per unit, each unit of the full build synthesized on its own as the
top of its own run (`make synth-units`, one `make synth-unit-<unit>` per row),
against the budgets of the design chapter. Cells are counted outside macros.
The slack is the worst setup slack after synthesis at 2.60 ns in the slow
corner, with an ideal clock and the port delays of the constraints. In
every unit the worst path starts or ends at a unit port. A unit alone keeps logic that
constants at its ports remove in the flat run, so the sum is above the flat
count. `make synth-units` fails while a unit is over its budget.

| unit | cells | flops | setup slack | budget |
|---|---|---|---|---|
| mdk_ing | 820 | 345 | +571.2 ps | 2,000 |
| mdk_rbuf | 2,784 | 486 | +99.0 ps | 4,000 |
| mdk_prs | 11,838 | 1,741 | +401.2 ps | 12,000 |
| mdk_adp | 9,784 | 619 | +469.0 ps | 10,000 |
| mdk_bcm | 7,655 | 641 | +146.7 ps | 7,500 |
| mdk_pair | 4,640 | 397 | +83.8 ps | 4,500 |
| mdk_act | 15,629 | 2,793 | +48.6 ps | 16,000 |
| mdk_ctx | 8,810 | 1,441 | +281.8 ps | 5,000 |
| mdk_cnt | 26,503 | 5,995 | +396.9 ps | 18,000 |
| mdk_axw | 7,853 | 1,899 | +211.8 ps | 7,500 |
| mdk_rng | 5,726 | 533 | +87.2 ps | 4,500 |
| mdk_csr | 10,991 | 2,661 | +57.3 ps | 12,000 |
| sum | 113,033 | 19,551 | | 103,000 |

Layout of the reduced build, unit by unit (`make pnr-<unit>`, both corners,
2.60 ns). Only these units have been through the flow so far, each on its
current RTL but for the comment and label pass of this tree, which left
their logic unchanged. mdk_rbuf, mdk_bcm and mdk_prs ran with the hold repair
margin of 20 ps. mdk_rng ran on this tree's RTL as it stands.

| unit | cells | nets routed | DRC | setup WC | hold WC | setup BC | hold BC | result |
|---|---|---|---|---|---|---|---|---|
| mdk_ing | 1,488 | 1,838 of 1,838 | 0 | +486.4 ps | +38.8 ps | +644.9 ps | +5.5 ps | pass |
| mdk_pair | 2,879 | 3,543 of 3,543 | 0 | +181.7 ps | +64.1 ps | +383.9 ps | +4.4 ps | pass |
| mdk_adp | 9,935 | 11,105 of 11,105 | 0 | +291.9 ps | +25.1 ps | +672.7 ps | +9.5 ps | pass |
| mdk_bcm | 5,852 | 6,777 of 6,777 | 0 | +94.8 ps | +37.8 ps | +300.2 ps | +3.4 ps | pass |
| mdk_rbuf | 2,768 | 3,779 of 3,779 | 0 | +259.1 ps | +26.3 ps | +447.1 ps | +14.4 ps | pass |
| mdk_prs | 14,252 | 14,920 of 14,920 | 0 | +506.4 ps | +24.4 ps | +655.4 ps | +16.8 ps | pass |
| mdk_rng | 6,387 | 7,428 of 7,428 | 0 | +33.0 ps | +35.8 ps | +307.0 ps | +16.5 ps | pass |

`make gls` runs the top-level bench in Verilator on the flat netlist that the
flow synthesizes from the reduced build, and `make gls-reset` runs the same
netlist in Icarus from unknown state. On this shared machine the synthesis
took 20 minutes and the Verilator build of the netlist 11 minutes, and the
test itself runs in seconds.

## Known issues

| item | status |
|---|---|
| unit budgets | the flat count meets its limit, but mdk_cnt (+8,503), mdk_ctx (+3,810), mdk_rng (+1,226), mdk_axw (+353), mdk_bcm (+155) and mdk_pair (+140) are over their own budgets (`make synth-units`). mdk_cnt keeps the space-saving table's keys, counts and valid bits with byte parity in flops (about 5,000 of its 5,995 flops) with 64 full-key compares, so every update decides in one cycle and every field it uses is checked. A variant that checked only the entries a decision takes measured 20,774 cells and was not kept, because an upset key could then change a decision before any check saw it. mdk_rng grew from 4,447 to 5,170 cells when its completion queue went from 8 to 16 entries for one context closing a 4 KiB chunk every 128 clocks, and to 5,726 when its entry store rows took a check byte. mdk_axw grew from 7,467 to 7,853 cells when the fields that set W lengths and match ring write responses moved from three register-file copies into flops, so no upset can change a W length or the response that answers a ring write. In mdk_ctx about 1,300 cells select among the 32 context macros and the rest are the free-chunk prefetch and the command queue. |
| SRAM margin | the register files of the ring unit, the manager's queues and flag stores and the prefetch marks bring the full build to 1,594,816 bits, 5,184 bits under 1.6 Mbit (`make synth`). |
| layout | `make pnr` has passed for mdk_ing, mdk_rbuf, mdk_pair, mdk_adp, mdk_bcm, mdk_prs and mdk_rng. The hold misses of mdk_bcm and mdk_rbuf in their first layouts were cleared by the hold repair margin of 20 ps, without RTL change. mdk_csr, mdk_act, mdk_ctx, mdk_cnt and mdk_axw have not been through the flow on their current RTL. The mdk_prs layout's detailed route took 2 hours 50 minutes and 6.1 GB on this shared machine, and the whole mdk_rng layout 36 minutes and 3.0 GB, two layouts at a time beside the other builds. |
| hold before placement | `make synth` reports -11.5 ps of hold slack at the `irq` output with an ideal clock, from the output's minimum delay of -50 ps. Each unit of `make synth-units` shows the same at its own outputs, from -10.2 ps (mdk_cnt) to -16.1 ps (mdk_ctx). The layouts check hold with the clock tree built. |
| formal depth | the ring unit's write-shape properties are proved unbounded by k-induction. Its data, order and progress properties and every manager property stay bounded (depths 12 to 18 at 4 tracker entries), because k-induction starts from states where the unit and the harness's model disagree, and no invariants tie the queue entries to the model. |
| unhit cover points | 3 of 80 (`dv/cover/known_unhit.txt`): the error log FIFO full, the prefetch descriptor FIFO full and the ring unit's completion queue full. No run fills the 16-entry error log (the campaign runs lose reports at the log's depth limit, which counts the reports still staged), `read_error` never has as many free-ring reads in flight as the descriptor FIFO holds, and `ring_load` fills only the ring unit's event queue. |
| campaign misses | 3 of 2,229 upsets went unflagged, all in header lanes 12 to 14 of write buffer rows, which the read stage replaces with fresh values and never sends (verification chapter). No run found a changed record in host memory without a flag. |
| three upsets on one record's flag | a data byte changed by a write buffer upset is flagged only by the burst's data parity event when the chunk's completion comes after the failed burst. Two more upsets in different bytes of that event's row of the ring entry store, before the row is read, send the event with its entry parity flag and untrusted fields, so no trusted flag names the chunk. One failed byte is restored by the row's check byte. No run places two upsets in one ring store row. |
| rewrite unit port margin | `make synth-unit-mdk_act` gives +48.6 ps, the worst path running from `hdr_ptr` through `hdr_ready` and the write port's row select to `act_wb_data` (731 of 780 ps), with the select passing a chain of six buffers in the synthesized netlist. |
| meeting runs | no run makes a scrub step meet a context or counter row with a pending write, a counter scrub finding meet a record of its context, a drain meet the counter scrub, a chunk flush meet the context scrub, or a space-saving clear end an update's search. `scrub_meet`, `flush` and `space_saving` exercise their meetings without asserting that they happened. |
| testbench drive rule | every bench drives block inputs with nonblocking assignments, because gated registers miss a blocking write at the clock edge, but no check enforces the rule (review row 33). |
| CI time on 8 cores | `.ci/run` took 32 minutes on 8 cores with two layouts on four of them, over the half-hour aim. An 8-core run with nothing beside it has not been made on this tree. The longest chains are the mutants (3,178 CPU seconds) and the unit bench builds (2,126). |
| counter quarantine report sequence | a record whose own counter row and the quarantine context's counter row both fail parity reports both rows, and if a space-saving report is logged between the two, the quarantine row's report carries that report's sequence number (0 after a window read) instead of the record's. Found by reading the counter unit, and no test places both upsets. A sequence register of its own for the quarantine report removes it. |
| scrub logging load | a bad bucket or prefetch row is logged again on every pass while another index of the same RAM is also bad, so under many upsets the scrub fills the 16-entry error log and later reports are counted as overflow. |
| counter finding and a full event ring | a counter scrub finding holds later record decisions while the event ring is full, as the specification states. |
| mixed-size throughput | the mixed run changes the record size in blocks, with the run bit cleared and the read structure rewritten between blocks, because the read structure can change only while idle. The pauses are left out of the figure. |
| reset sweep | the context sweep takes 4,096 cycles, one row per cycle. |
| small free ring | a free ring of 2 entries gives the prefetch 130 places (128 in the FIFO and 2 staged), because each entry keeps to the FIFO bank of its 8-byte lane. |
| ring pairing | two ring entries share a beat only when the ring base is 32-byte aligned. A base 16 bytes past a 32-byte boundary is written one entry per beat. |
| surviving mutants | M44 (the write buffer's room figure made 64 rows pessimistic) survives `test-act`. On a copy, run by hand, `make test-throughput` catches it with 1,024-byte records at 77.11% acceptance, but the mutant run does not use that target, because it needs the top-level build, so M44 is waived with that reason. M35 is waived with its reason in `dv/mutants/known_survivors.tsv`. M17 and M32 apply the same fault to the same line, so the 31 rows hold 30 distinct faults. |
