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
a copy of the tree). The top-level testbench is built once with coverage
instrumentation and serves both `test` and `coverage`, and the mutant builds
share a compiler cache (`ccache`). `.ci/run` installs what the checks need and
calls `make -j$(nproc) ci` with one Verilator job per build, two for the
top-level build and up to three mutant copies at a time, never more than the
machine has cores. Every top-level run of `make test` also serves coverage.
Top-level runs that fail on the current RTL are listed in
`KNOWN_FAIL_RUNS` of `mk/top.mk` (campaign runs in `CAMPAIGN_KNOWN_FAIL` of
`mk/top_integrity.mk`), and cover points that no test reaches yet in
`dv/cover/known_unhit.txt`. Both are reported without failing the run, and
each is a known issue below.

Outside CI: `make synth`, `make synth-units`, `make pnr`, `make io-paths`
(port path depths of every unit), `make gls` (one top-level test on the
reduced build's synthesized netlist), `make gls-reset` (the netlist leaves
reset from unknown state with known control outputs, in Icarus) and
`make model` (the Murphi protocol models, Debian package `rumur`).

A `.ci/run` on a clean clone of this tree, with an empty HOME, on this 8-core
machine while two layouts and other builds ran, stopped after 1,811 seconds
(30 minutes) at the campaign run that is now listed as known failing. Every
part that had finished by then passed: lint, elab, the unit tests, formal and
the mutants. Resumed in the same clone with its finished targets kept, the
rest (the remaining top-level runs, the campaign, the scrub tests, the known
runs and coverage) passed in 578 seconds, so a complete run takes about 40
minutes here. The top-level build is the longest chain, because the bench's
stimulus process is compiled as one C++ file for about 18 minutes.

Tools: Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, SymbiYosys
with Yices, Icarus Verilog 13, ccache, Python 3 with NumPy, and the OpenROAD flow with
the ASAP7 platform (`FLOW_HOME`).

## Features

- AXI4-Stream record port with header, keep, length and tlast checks,
  malformed records dropped and counted, and resynchronization at tlast.
- Read structures of up to 8 template, index, UMI and skip segments.
- Barcode matching at Hamming distance one on four half-key tables with two
  mixes each, no-calls counted as mismatches, and ambiguity detection; the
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
- Parity on every table, context, counter, tracker and prefetch entry, with
  quarantine before commit and logging after it, and a patrol scrub that
  checks every barcode, pair, context, counter, prefetch and tracker entry in
  spare RAM cycles; a write error response stops delivery until the resume
  command.
- Register groups that hold their value sit on integrated clock gates
  (`mdk_greg`), so held storage has no hold multiplexers and does not toggle.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| ingress acceptance, 2x151+2x10 records, 4,096 samples, responses after 200 to 768 cycles | 97% | 99.83% (W busy 97.31%) | `make test-throughput` |
| ingress acceptance, 128-byte records | 95% | 99.28% (W busy 98.66%) | `make test-throughput` |
| ingress acceptance, 1,024-byte records | 97% | 99.83% (W busy 97.49%) | `make test-throughput` |
| ingress acceptance, record sizes from 128 to 1,024 bytes in blocks | 95% | 99.67% (W busy 96.94%) | `make test-throughput` |
| single-bit upsets flagged under traffic over 8 runs | 99.5% | 2,012 of 2,016 (99.80%) | `make test-campaign` |
| SRAM, full build | 1.6 Mbit | 1,593,344 bits in 88 macros | `make synth` |
| standard cells outside macros, full build | 120,000 | 90,601 | `make synth` |
| worst setup slack at 2.60 ns, slow corner, after synthesis (no wires, ideal clock) | 0 or more | +385.2 ps, register to register (adapter configuration to the adapter index stage) | `make synth` |
| line coverage of `rtl/`, unit and top-level tests | 90% | 709 of 709 points (100.0%) | `make coverage` |
| branch coverage of `rtl/` | 90% | 1,009 of 1,014 points (99.5%) | `make coverage` |
| test plan cover points hit | all | 60 of 71, the rest listed below | `make coverage` |
| formal proofs of the manager and ring unit | pass | pass: the ring unit's write-shape properties unbounded (k-induction), the rest bounded at depths 12 to 20 | `make formal` |

Cells per unit, each unit synthesized on its own (`make synth-unit-<unit>`,
the rows of `make synth-units`), against the budgets of the design chapter.
The rows of mdk_act, mdk_ctx, mdk_cnt, mdk_axw and mdk_rng were measured after
their last change, the others before it and unchanged since. A unit alone
keeps logic that constants at its ports remove in the flat run, so the sum is
above the flat count.

| unit | cells | flops | budget |
|---|---|---|---|
| mdk_ing | 820 | 345 | 2,000 |
| mdk_rbuf | 2,783 | 486 | 4,000 |
| mdk_prs | 11,837 | 1,741 | 12,000 |
| mdk_adp | 9,783 | 619 | 10,000 |
| mdk_bcm | 7,654 | 641 | 7,500 |
| mdk_pair | 4,639 | 397 | 4,500 |
| mdk_act | 15,555 | 2,763 | 16,000 |
| mdk_ctx | 11,036 | 1,763 | 5,000 |
| mdk_cnt | 14,172 | 3,192 | 18,000 |
| mdk_axw | 7,497 | 1,712 | 7,500 |
| mdk_rng | 4,523 | 476 | 4,500 |
| mdk_csr | 10,708 | 2,594 | 12,000 |
| sum | TBD |

Layout of the reduced build, unit by unit (`make pnr-<unit>`, both corners,
2.60 ns). Only these units have been through the flow so far. mdk_adp and
mdk_bcm ran on their current RTL, and the rows of mdk_ing, mdk_pair and
mdk_rbuf come from earlier runs.

| unit | cells | nets routed | DRC | setup WC | hold WC | setup BC | hold BC | result |
|---|---|---|---|---|---|---|---|---|
| mdk_ing | 1,488 | 1,838 of 1,838 | 0 | +486.4 ps | +38.8 ps | +644.9 ps | +5.5 ps | pass |
| mdk_pair | 2,879 | 3,543 of 3,543 | 0 | +181.7 ps | +64.1 ps | +383.9 ps | +4.4 ps | pass |
| mdk_adp | 9,935 | 11,105 of 11,105 | 0 | +291.9 ps | +25.1 ps | +672.7 ps | +9.5 ps | pass |
| mdk_bcm | 5,717 | 6,642 of 6,642 | 0 | +79.7 ps | +9.9 ps | +294.9 ps | -10.8 ps | fails hold |
| mdk_rbuf | 2,796 | 3,805 of 3,805 | 0 | +674.8 ps | -8.0 ps | +979.1 ps | -9.0 ps | fails hold |

The netlist tests pass. `make gls` runs the `match` test (seed 1) on the
reduced build's synthesized netlist in Verilator against the model's expected
results (about 7 minutes), and `make gls-reset` shows every control output of
the netlist known for 200 cycles after reset from unknown state, in Icarus.

## Known issues

| item | status |
|---|---|
| unit budgets | the flat count meets its limit, but mdk_ctx (+6,036), mdk_bcm (+154), mdk_pair (+139) and mdk_rng (+23, after its entry parity) are over their own budgets. In mdk_ctx about 1,300 cells select among the 32 context macros, about 5,000 are the free-chunk prefetch (1,200 of them the 256 bad-entry marks in flops, which the 64-bit prefetch row has no room for), and about 1,300 the command queue with its six-way input select. |
| SRAM margin | the register files that now hold the ring unit's entries and the manager's queues and flag stores bring the full build to 1,593,344 bits, 6,656 bits under 1.6 Mbit (`make synth`). |
| layout | `make pnr` has passed for mdk_ing, mdk_pair and mdk_adp. mdk_bcm misses hold by 10.8 ps at BC from a gated register (`u_copy_s5`) to the output `bcm_res_seq`, and mdk_rbuf by 9 ps at both corners; the flow's hold repair works on estimated wires and found nothing before the detailed route. A hold repair margin of 20 ps is now set for every unit but has not yet been through a layout; failing that, the output is driven from a flop on `clk`. mdk_rng and mdk_axw now have no input-to-output path (`make io-paths`), and their layouts were still running when these results were taken. mdk_prs, mdk_act, mdk_ctx, mdk_cnt and mdk_csr have not been laid out. Each layout took about three hours on this shared machine. |
| rewrite unit output timing | `make synth-unit-mdk_act` reports -5.0 ps of setup slack, port budget included, from `hdr_ptr` to the lane 12 parity bit of `act_wb_data`. The path is unchanged by the key queue parity, and the same target gave +5.4 ps on the same start point before it, so the change of the mapped netlist is the likely cause. The unit's worst register-to-output arrival in the design chapter's port table is 729 ps against a budget of 780 ps, so the path needs a register or a shorter select. |
| hold before placement | `make synth` reports -11.5 ps of hold slack at the `irq` output with an ideal clock, from the output's minimum delay of -50 ps. The layouts check hold with the clock tree built. |
| formal depth | the ring unit's write-shape properties are proved unbounded by k-induction. Its data, order and progress properties and every manager property stay bounded (depths 12 to 20 at 4 tracker entries), because k-induction starts from states where the unit and the harness's model disagree, and no invariants tie the queue entries to the model. |
| full tracker | `tracker_full` passes and writes a completion in the tracker's reserve (253 bursts outstanding at most). No run keeps 256 bursts outstanding, so that cover point stays unhit. |
| unhit cover points | 11 of 71 (`dv/cover/known_unhit.txt`): free-ring read error responses and their error-log source, upsets of index bytes, template bytes and space-saving entries at the top level, a full tracker (252 and 256 bursts), and full queues for the tracker's ring writes, the prefetch descriptors and both ring response queues. The new directed runs aimed at most of them (`read_error`, `space_upset`, `tracker_full`, `ring_load`) pass but are not yet in the coverage run list of `mk/coverage.mk`, so their hits are not counted. |
| ingress upset run | `parity_malformed:1` (upsets of index and template bytes between ingress and the record store, then a malformed record) is a listed known failing run. It stops on the ingress checker's `a_beat_parity`, which sees the bit that the bench forces on the ingress output. The bench turns assertions off for that clock edge with `$assertoff`, which does not stop this bound checker in Verilator, so the run still fails there and its expected log entries are not reached. |
| unflagged record in the campaign | In `campaign-3`, upset 23 changes a data byte of record 385 in the write buffer, and upset 27 flips address bit 36 in the tracker entry of that record's burst. The burst's data parity event then named another chunk, so the record's own chunk carried no flag. Tracker entries now carry a check byte that restores a single failed kind, context or address byte, and `campaign-3` is no longer listed as failing. With the RTL before the check byte, `campaign_replay-3` (its first 27 upsets) fails as `campaign-3` did. The manager bench run `tracker_parity` fails without the check byte and passes with it. `campaign-3` and `campaign_replay-3` have not yet been run on the RTL with the check byte. |
| campaign misses | 4 of 2,016 upsets went unflagged: write-buffer row 110 bit 279 (a parity bit), row 126 bit 111, row 124 bit 119 and row 108 bit 115. Each is printed by its run, and none was diagnosed one by one. Apart from `campaign-3`, no run found a corrupted byte in host memory without a flag. |
| ring entries | the ring unit keeps its 12 waiting entries in a register file without parity, as it kept them in flops before. An upset there reaches the ring unflagged. |
| space-saving signature stalls | the space-saving table finds a key by a 12-bit signature held in flops and reads the matching entries from its register file one per cycle. With three or more entries sharing one signature, the decision waits one cycle per extra entry (`cnt_ctx_stall`); random keys meet this in fewer than 1 of 8,000 updates. |
| scrub logging load | a bad bucket or prefetch row is logged again on every pass while another index of the same RAM is also bad, so under many upsets the scrub fills the 16-entry error log and later reports are counted as overflow. |
| counter finding and a full event ring | a counter scrub finding holds later record decisions while the event ring is full, as the specification states. |
| mixed-size throughput | the mixed run changes the record size in blocks, with the run bit cleared and the read structure rewritten between blocks, because the read structure can change only while idle. The pauses are left out of the figure. |
| reset sweep | the context sweep takes 4,096 cycles, one row per cycle. |
| small free ring | a free ring of 2 entries gives the prefetch 130 places (128 in the FIFO and 2 staged), because each entry keeps to the FIFO bank of its 8-byte lane. |
| ring pairing | two ring entries share a beat only when the ring base is 32-byte aligned. A base 16 bytes past a 32-byte boundary is written one entry per beat. |
| key queue parity | the rewrite unit's key queue (64 x 64 register file) stores the undetermined index keys without parity, and no error-log source code is free for a finding there. |
| surviving mutants | M44 (the write-buffer room figure made 64 rows pessimistic) survives `test-act` but is killed by `make test-throughput` (1,024-byte records fall to 77.11% acceptance, run by hand on a copy); the mutant run does not use that target because it needs the top-level build, so M44 is waived with that reason. M35 is waived with a reason (`dv/mutants/known_survivors.tsv`). M17 and M32 apply the same fault to the same line, so the 31 rows hold 30 distinct faults. |
