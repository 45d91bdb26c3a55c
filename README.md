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
the protocol models `doc/protocol_models.rst` and the design review
`doc/design_review.rst`. The host register header is `sw/include/mdk_regs.h`.

## Builds

| build | samples | barcodes per index read | record store | file list |
|---|---|---|---|---|
| full | 4,096 | 2,048 | 8 KiB | `rtl/full.f` |
| reduced | 256 | 128 | 2 KiB | `rtl/reduced.f` (`MDK_REDUCED`) |

`make pnr` runs the reduced build through the OpenROAD flow, and `make synth`
synthesizes the full build with the ASAP7 macros.

## Running the checks

The test command is `make ci`. It runs `lint` (Verilator `-Wall` and slang on
both builds, waivers in `rtl/lint_waivers.vlt`), `test` (unit testbenches, the
reference model's self-tests, the top-level tests, the patrol scrub tests and
the upset campaign), `elab` (Yosys finds no latch, combinational loop,
undriven or multiply driven net) and `mutants` (deliberate one-line faults,
each run against its unit's test). `.ci/run` installs what the checks need
and calls `make ci`. Top-level runs that fail on the current RTL are listed
in `KNOWN_FAIL_RUNS` of `mk/top.mk`. `make test-known` still runs them and
prints their state without failing, and each is a known issue below.

Tools: Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, Python 3 with
NumPy, and the OpenROAD flow with the ASAP7 platform for `synth`,
`synth-units` and `pnr` (`FLOW_HOME`). `make model` runs the Murphi protocol
models (Debian package `rumur`) outside CI.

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

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| ingress acceptance, 2x151+2x10 records, 4,096 samples, responses after 200 to 768 cycles | 97% | 99.86% (W busy 97.34%) | `make test-throughput` |
| ingress acceptance, 128-byte records | 95% | 99.19% (W busy 98.58%) | `make test-throughput` |
| ingress acceptance, 1,024-byte records | 97% | 99.88% (W busy 97.54%) | `make test-throughput` |
| ingress acceptance, record sizes from 128 to 1,024 bytes in blocks | 95% | 99.67% (W busy 96.96%) | `make test-throughput` |
| single-bit upsets flagged, 2,015 injected under traffic over 8 runs | 99.5% | 2,011 (99.80%) | `make test-campaign` |
| SRAM, full build | 1.6 Mbit | 1,597,440 bits in 51 macros | `make synth` |
| standard cells outside macros, full build | 120,000 | 150,913 | `make synth` |
| worst register-to-register setup slack at 2.60 ns, slow corner, after synthesis | 0 or more | +87 ps (no wires, ideal clock) | `make synth` |

Cells per unit, each unit synthesized on its own (`make synth-units`), against
the budgets of the design chapter:

| unit | cells | flops | budget |
|---|---|---|---|
| mdk_ing | 842 | 345 | 2,000 |
| mdk_rbuf | 3,659 | 486 | 3,000 |
| mdk_prs | 14,662 | 2,083 | 12,000 |
| mdk_adp | 21,886 | 681 | 12,000 |
| mdk_bcm | 8,713 | 641 | 9,000 |
| mdk_pair | 5,277 | 397 | 5,000 |
| mdk_act | 26,495 | 3,787 | 20,000 |
| mdk_ctx | 12,361 | 1,636 | 8,000 |
| mdk_cnt | 32,011 | 7,266 | 16,000 |
| mdk_axw | 16,433 | 2,917 | 10,000 |
| mdk_rng | 10,462 | 1,427 | 6,000 |
| mdk_csr | 16,150 | 2,581 | 10,000 |
| sum | 168,951 | 24,247 | 113,000 |

`make synth`, `make synth-units` and `make pnr` are not part of `make ci`.
The synthesis figures come from this RTL with the area mapping and Brent-Kung
carry chains that `syn/config.mk` selects.

## Known issues

| item | status |
|---|---|
| standard cells | `make synth` counts 150,913 cells outside macros against the 120,000 limit, after two rounds of unit redesign. Every unit but mdk_ing and mdk_bcm is over its budget (table above). The largest are mdk_cnt, whose 64-entry space-saving table is about 5,900 bits of flops with their load multiplexers, mdk_act, mdk_adp and mdk_axw. The next savings need decisions beyond one unit: a clock-gate wrapper for held register groups (most of the load multiplexers; the platform marks its ICG cells as not to be used), the rewrite unit's key queue in a register-file macro (about 4,000 cells, but it needs 4,096 bits of SRAM where 2,560 are left), dropping the per-lane position that the parser still sends but the rewrite unit no longer reads (about 320 flops), and scoring the second template read of the adapter finder one slot later (estimated 9,000 cells, with its last-beat result two clocks after eop). |
| setup slack | the worst path after synthesis, in the error log's overflow count, has +87 ps of slack at 2.60 ns without wires, so layout will probably need that path shortened. |
| layout | `make pnr` has not been run. The reduced build shrinks only the RAMs, so layout has to go unit by unit. Timing has been checked only after synthesis, without wires. |
| formal and coverage | the SymbiYosys proofs and the coverage target are not built. |
| tracker reserve test | the top-level `tracker_full` run fails (a listed known run). Since a beat takes one ring write at a time, its stimulus (a 2-entry completion ring, responses after 2,500 to 3,000 cycles) keeps at most 250 bursts outstanding and no completion-ring write goes out in the 4-slot reserve. A stimulus that reaches the reserve under the new rule has not been found; 4, 8 and 16-entry completion rings did not reach it either. |
| campaign misses | 4 of 2,015 upsets went unflagged in the last campaign: write-buffer row 70 bit 79, row 64 bit 88 and row 20 bit 115, and context entry 79 bit 34. None of them let a corrupted byte reach host memory without a flag, which the campaign checks separately. Misses of earlier runs were bits of header bytes 12 to 14 in write-buffer rows, whose parity is replaced before it is checked as the header leaves the buffer, a context entry overwritten by a record before any read, and a report lost to error log overflow. These four were not diagnosed one by one. The margin over 99.5 percent is small. |
| scrub logging load | a bad bucket or prefetch row is logged again on every pass while another index of the same RAM is also bad, so under many upsets the scrub fills the 16-entry error log and later reports are counted as overflow. |
| counter finding and a full event ring | a counter scrub finding holds later record decisions while the event ring is full, as the specification states. |
| mixed-size throughput | the mixed run changes the record size in blocks, with the run bit cleared and the read structure rewritten between blocks, because the read structure can change only while idle. The pauses are left out of the figure. |
| reset sweep | the context sweep takes 4,096 cycles, one row per cycle. |
| small free ring | a free ring of 2 entries gives the prefetch 130 places (128 in the FIFO and 2 staged), because each entry keeps to the FIFO bank of its 8-byte lane. |
| ring pairing | two ring entries share a beat only when the ring base is 32-byte aligned. A base 16 bytes past a 32-byte boundary is written one entry per beat. |
| untested cases | no test has a record and a context scrub finding on the same context in the same commit slot, the prefetch and tracker pass times are checked exactly only with commit idle, and no test lowers `SCRUB_CTRL.INTERVAL` below a running step count. |
| surviving mutants | M18 survives its unit test and needs a miter proof. M35 is waived with a reason, and M39 is proved equivalent with eqy (`dv/mutants/known_survivors.tsv`). |
