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
