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
reference model's self-tests and the top-level tests), `elab` (Yosys finds no
latch, combinational loop, undriven or multiply driven net) and `mutants`
(deliberate one-line faults, each run against its unit's test). `.ci/run`
installs what the checks need and calls `make ci`.

Tools: Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, Python 3 with
NumPy, and the OpenROAD flow with the ASAP7 platform for `synth` and `pnr`
(`FLOW_HOME`). `make model` runs the Murphi protocol models (Debian package
`rumur`) outside CI.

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
  up to 256 bursts outstanding.
- Six narrow counters per context with forwarding, half-range posts to the
  event ring, the drain command and the chunk flush.
- Completion and event rings with phase bits and coalesced interrupts.
- Parity on every table, context, counter, tracker and prefetch entry, with
  quarantine before commit and logging after it; a write error response stops
  delivery until the resume command.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| ingress acceptance, 2x151+2x10 records, 4,096 samples, responses after 200 to 768 cycles | 97% | 99.92% (W busy 97.40%) | `make test-throughput` |
| ingress acceptance, 128-byte records | 95% | 99.26% (W busy 98.63%) | `make test-throughput` |
| SRAM, full build | 1.6 Mbit | 1,576,960 bits in 51 macros | `make synth` |
| standard cells outside macros, full build | 120,000 | 160,594 | `make synth` |
| worst register-to-register setup slack at 2.60 ns, slow corner, after synthesis | 0 or more | +775 ps (no wires, ideal clock) | `make synth` |

`make synth` and `make pnr` are not part of `make ci`. The synthesis figures
come from the flow's default flat synthesis of this RTL before its last
changes, which were not synthesized again: a smaller mdk_act (7 percent fewer
cells and 15 percent fewer flops in a per-unit Yosys map), the one-mismatch
flag of quarantined records, the read-error log owner, the completion entry
formatting and two file splits.

## Known issues

| item | status |
|---|---|
| standard cells | `make synth` counts 160,594 cells outside macros against the 120,000 limit. The largest overshoots against the unit budgets, in the flow's hierarchical run, are mdk_act (49,647 against 16,000, before its latest reduction), mdk_adp (26,284 against 10,000), mdk_prs (23,362 against 12,000), mdk_axw with mdk_rng (28,898 against 12,000) and mdk_csr (17,252 against 12,000). |
| layout | `make pnr` has not been run. The reduced build still has about 163,000 cells, because it shrinks only the RAMs, so layout has to go unit by unit. Timing has been checked only after synthesis, without wires. |
| space-saving table | not built. Window reads of table 5 get SLVERR and the clear command has no effect. |
| patrol scrub | not built. An upset in a table, context or counter entry is found only when a record or a window read reads it. |
| integrity campaign | the 2,000-upset fault campaign of the acceptance list has not been built. Upsets are injected by the unit benches and by the top-level fault kinds only. |
| formal and coverage | the SymbiYosys proofs and the coverage target are not built. |
| error log detail | mdk_bcm and mdk_pair log only the first failing bucket of a record. mdk_axw logs write-response errors with sequence 0, and WRITE_ERROR_ADDR is not updated by a failed ring write. |
| drain under traffic | the unit bench checks a drain that races records only by conservation. No top-level test issues a drain. |
| 32-beat records | the read pass is about 80 percent busy for 32-beat records, because a record reserves its input length in the write buffer. |
| reset sweep | the context sweep takes 4,096 cycles, one row per cycle. |
| small free ring | a free ring of 2 entries gives the prefetch only 128 usable places. |
| adapter parity | the beat held when an abort arrives is not parity-checked by mdk_adp. |
| ring pairing | two ring entries share a beat only when the ring base is 32-byte aligned. |
| protocol model cases | the model counterexamples of a completion-ring write failing twice, and of a ring entry consumed before its error response, have no directed test on the RTL yet. The `ring_full` test does not fill the burst tracker. |
| surviving mutants | M01 and M18 survive their unit tests (`dv/mutants/known_survivors.tsv`): M01 needs a test that overflows the failed-context table of mdk_axw, and M18 needs a miter proof. M23 and M28 are waived with reasons, M05 and M26 are proved equivalent with eqy. |
| flush order | the order of the completions of a chunk flush is not specified, and the top-level test compares them in any order. |
