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
a copy of the tree). `.ci/run` installs what the checks need and calls
`make -j4 ci`. Top-level runs that fail on the current RTL are listed in
`KNOWN_FAIL_RUNS` of `mk/top.mk`, and cover points that no test reaches yet in
`dv/cover/known_unhit.txt`. Both are reported without failing the run, and
each is a known issue below.

Outside CI: `make synth`, `make synth-units`, `make pnr`, `make io-paths`
(port path depths of every unit), `make gls` (one top-level test on the
reduced build's synthesized netlist), `make gls-reset` (the netlist leaves
reset from unknown state with known control outputs, in Icarus) and
`make model` (the Murphi protocol models, Debian package `rumur`).

On this 8-core machine with `make -j4`, the parts took: the whole `test`
target about 24 minutes, `coverage` 20, `mutants` 20 and `formal` about 4,
each measured alone while other builds ran. The last complete `.ci/run`
stopped after 27 minutes at a proof that no longer elaborated, which was then
fixed, so a full run of this tree has not been timed end to end.

Tools: Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, SymbiYosys
with Yices, Icarus Verilog 13, Python 3 with NumPy, and the OpenROAD flow with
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
| ingress acceptance, 2x151+2x10 records, 4,096 samples, responses after 200 to 768 cycles | 97% | 99.84% (W busy 97.31%) | `make test-throughput` |
| ingress acceptance, 128-byte records | 95% | 99.31% (W busy 98.70%) | `make test-throughput` |
| ingress acceptance, 1,024-byte records | 97% | 99.85% (W busy 97.50%) | `make test-throughput` |
| ingress acceptance, record sizes from 128 to 1,024 bytes in blocks | 95% | 99.73% (W busy 97.02%) | `make test-throughput` |
| single-bit upsets flagged under traffic over 8 runs | 99.5% | 2,008 of 2,013 (99.75%) | `make test-campaign` |
| SRAM, full build | 1.6 Mbit | 1,568,768 bits in 82 macros | `make synth` |
| standard cells outside macros, full build | 120,000 | 102,565 | `make synth` |
| worst setup slack at 2.60 ns, slow corner, after synthesis (no wires, ideal clock) | 0 or more | +485.6 ps, register to register | `make synth` |
| line coverage of `rtl/`, unit and top-level tests | 90% | 694 of 694 points (100.0%) | `make coverage` |
| branch coverage of `rtl/` | 90% | 973 of 978 points (99.5%) | `make coverage` |
| test plan cover points hit | all | 60 of 72, the rest listed below | `make coverage` |
| formal proofs of the manager and ring unit | pass | pass, bounded at depths 13 to 20 | `make formal` |

Cells per unit, each unit synthesized on its own (`make synth-units`), against
the budgets of the design chapter. A unit alone keeps logic that constants at
its ports remove in the flat run, so the sum is above the flat count.

| unit | cells | flops | budget |
|---|---|---|---|
| mdk_ing | 820 | 345 | 2,000 |
| mdk_rbuf | 2,783 | 486 | 4,000 |
| mdk_prs | 11,837 | 1,741 | 12,000 |
| mdk_adp | 9,783 | 619 | 10,000 |
| mdk_bcm | 7,654 | 641 | 7,500 |
| mdk_pair | 4,639 | 397 | 4,500 |
| mdk_act | 15,338 | 2,735 | 16,000 |
| mdk_ctx | 11,383 | 1,650 | 5,000 |
| mdk_cnt | 22,899 | 5,424 | 18,000 |
| mdk_axw | 9,828 | 2,553 | 7,500 |
| mdk_rng | 7,234 | 1,426 | 4,500 |
| mdk_csr | 10,708 | 2,594 | 12,000 |
| sum | 114,906 | 20,611 | 103,000 |

Layout of the reduced build, unit by unit (`make pnr-<unit>`, both corners,
2.60 ns). Only these units have been through the flow so far.

| unit | cells | nets routed | DRC | setup WC | hold WC | setup BC | hold BC | result |
|---|---|---|---|---|---|---|---|---|
| mdk_ing | 1,488 | 1,838 of 1,838 | 0 | +486.4 ps | +38.8 ps | +644.9 ps | +5.5 ps | pass |
| mdk_pair | 2,879 | 3,543 of 3,543 | 0 | +181.7 ps | +64.1 ps | +383.9 ps | +4.4 ps | pass |
| mdk_rbuf | 2,796 | 3,805 of 3,805 | 0 | +674.8 ps | -8.0 ps | +979.1 ps | -9.0 ps | fails hold |
| mdk_rng | | | | -198 ps after global route | | | | fails setup, stopped |

The netlist test `make gls-reset` passes: every control output of the
reduced build's netlist is known for 200 cycles after reset from unknown
state. `make gls` fails (known issues).

## Known issues

| item | status |
|---|---|
| unit budgets | the flat count meets its limit, but mdk_bcm (+154), mdk_pair (+139), mdk_ctx (+6,383), mdk_cnt (+4,899), mdk_axw (+2,328) and mdk_rng (+2,734) are over their own budgets (`make synth-units`). The space-saving table alone is about 17,600 cells (64 parallel 48-bit key compares and 16-bit count compares in flops), the context unit still carries the command FIFO, two fit copies and the prefetch, and the ring unit keeps 12 queue entries that repeat data the tracker already held. |
| layout | `make pnr` has run for four units only. mdk_rbuf routes clean but misses hold by 9 ps at both corners (an earlier port budget of half a period each side). mdk_rng misses setup by 198 ps after global route on `cnt_evt_valid` to `rng_axw_evt_ready`, a ready that depends on another unit's valid in the same cycle. `make io-paths` finds the same kind of path in mdk_ctx (`cnt_ctx_perr` to `ctx_cnt_hold`), mdk_axw (`m_axi_awready` and the tracker count to `axw_rwr_ready`) and mdk_cnt (`csr_tbl_index` to `cnt_tbl_perr`); each needs one side registered before the unit runs pass under the split port budget. The other eight units have not been laid out. |
| netlist test | `make gls` (the `match` test on the reduced netlist in Verilator) stops on the AXI4 checker's write-burst overrun at 13,105 ns, while the same folder passes on the reduced RTL with and without the macro tiling. Not diagnosed. A race between flops on gated clocks and flops on `clk` in a zero-delay netlist simulation is the first suspect. |
| space-saving parity | the table keeps key and count in flops for its parallel compares and a full copy of every entry with parity in a register file. An upset of a flop count bit is not detected (it can only change which entry a minimum reload picks), and an upset of the register file's key copy is seen by a window read but not by a hit. |
| formal depth | every proof is bounded (depths 13 to 20 at 4 tracker entries); abc pdr did not converge in 5 minutes. The ring unit's event entries, its retry after SLVERR, stop and resume, and reset are not in its proof. |
| tracker reserve test | the top-level `tracker_full` run fails (a listed known run): its stimulus keeps at most 251 bursts outstanding and no completion-ring write lands in the reserve. The reserve is proved instead (`make formal`, `a_reserve_shared` and the completion-ring wait), and the cover points of a full tracker are listed as unhit. |
| unhit cover points | 12 of 72 (`dv/cover/known_unhit.txt`): free-ring read error responses and their error-log source, upsets of index bytes, template bytes and space-saving entries at the top level, the window read of table 2B, a full tracker (252 and 256 bursts), and full FIFOs for the tracker's ring FIFO, the prefetch descriptors and both ring response queues. |
| untested cases | no test has a record and a context scrub finding on the same context in the same commit slot, and the tracker scrub pass time is checked only with commit idle. `SCRUB_CTRL.INTERVAL` lowered below a running step count and the prefetch pass under commit traffic have directed runs (`scrub_interval`, `scrub_prefetch_traffic`). |
| campaign misses | 5 of 2,013 upsets went unflagged in the last campaign: write-buffer row 112 bit 109, row 126 bit 111 and row 98 bit 115, and context entries 1221 bit 43 and 1223 bit 5. The three write-buffer bits all sit in lane 12, the lane of header byte 12, which the read stage replaces with the final context and fresh parity, so a header row's stored byte never leaves the block; a row already read and waiting to be rewritten is never read again either. An upset context entry is flagged by every read (record, scrub or flush), so an unflagged one was replaced by a pending write-back before any read, which the specification allows. Neither was confirmed for these five one by one. The campaign checks separately that no corrupted byte reached host memory without a flag, and every run passed that check. |
| scrub logging load | a bad bucket or prefetch row is logged again on every pass while another index of the same RAM is also bad, so under many upsets the scrub fills the 16-entry error log and later reports are counted as overflow. |
| counter finding and a full event ring | a counter scrub finding holds later record decisions while the event ring is full, as the specification states. |
| mixed-size throughput | the mixed run changes the record size in blocks, with the run bit cleared and the read structure rewritten between blocks, because the read structure can change only while idle. The pauses are left out of the figure. |
| reset sweep | the context sweep takes 4,096 cycles, one row per cycle. |
| small free ring | a free ring of 2 entries gives the prefetch 130 places (128 in the FIFO and 2 staged), because each entry keeps to the FIFO bank of its 8-byte lane. |
| ring pairing | two ring entries share a beat only when the ring base is 32-byte aligned. A base 16 bytes past a 32-byte boundary is written one entry per beat. |
| key queue parity | the rewrite unit's key queue (64 x 64 register file) stores the undetermined index keys without parity; every error-log source code is taken, so a finding there has no code yet. |
| surviving mutants | M44 (the write-buffer room figure made 64 rows pessimistic) survives `test-act` but is killed by `make test-throughput` (1,024-byte records fall to 77.11% acceptance, run by hand on a copy); the mutant run does not use that target because it needs the top-level build, so M44 is waived with that reason. M35 is waived with a reason, and M18 (proved with sby by k-induction) and M39 (eqy) are equivalent (`dv/mutants/known_survivors.tsv`). |
