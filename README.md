<!--
=============================================================================
README.md : Dalian-DSP overview, build and test
=============================================================================
-->

# Dalian-DSP

Dalian-DSP is the receive DSP for one digital subcarrier of a dual-polarization
coherent optical link, written in SystemVerilog. It takes 64 complex samples
per polarization per clock (8-bit I and Q) and returns max-log soft bits of up
to 32 dual-polarization symbols per clock to the FEC, at a nominal 360 MHz.
The datasheet is in `doc/` (reStructuredText, `doc/index.rst`), the register
header for software in `sw/dl_regs.h`.

## Block diagram

```
 s_axis ──► dl_ingress ──► dl_interp ═══ elastic buffer ═══► dl_mimo ──► dl_foe ──► dl_cpr ──► dl_frame ──► dl_demap ──► m_axis
            DC, IQ,         Farrow  ▲        │                  ▲  │        │ ▲        │           │ │  │                │
            skew, AGC       gearbox │        │                  │  │        │ │ known  │           │ │  │ map            │ LLR, FIFO
                │              ▲    │ shift  │ block + sideband │  │        │ └─symbols┼── pilots ─┘ │  └────► dl_foe    │
                ▼              │    │ req    ▼                  │  ▼        │          ▼             │                   ▼
              dl_ted ──NCO─────┘    └───── dl_grad ◄─ dl_err ◄──┴── r, θ ───┴──────────┘        dl_mon (acquisition, SNR, irq)
              Gardner, PI            taps, centroid    CMA                                                ▲
                                                                                              dl_csr (APB4, shadow commit,
              sample domain  │  symbol domain                                                          pilot memory, snapshots)
```

The sample domain steps once per accepted input block, the symbol domain once
per block released by the elastic buffer. Both run on the one clock.

## Features

The first release runs end to end through the real top level with QPSK, CMA,
Viterbi-Viterbi, header lock with swap, quarter-turn and X/Y alignment, at
exactly two samples per symbol. The state of every unit and every known
limitation is listed in `doc/known_issues.rst`.

## Builds

| Build | Define | LANES | MAX_TAPS | File list |
|---|---|---|---|---|
| Full | (none) | 64 | 24 | `rtl/dl_full.f` |
| Reduced (layout, most tests) | `DL_REDUCED` | 8 | 8 | `rtl/dl_reduced.f` |

## Build and test

The test command is:

```
make lint elab test mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys (`read_slang`) reads both builds and fails on a latch, loop, undriven or multiply driven net |
| `make test` | Every test of `dv/tests.txt`: unit testbenches, top-level tests, model self-tests and proofs |
| `make unit-<name>` | One unit testbench from `dv/unit/<name>` |
| `make formal` | The SymbiYosys proofs of `dv/tests.txt` |
| `make mutants` | The mutant rows of `dv/mutants/mutants.tsv` that are enabled for CI |

Tools: Verilator 5.052, slang, Yosys with the slang front end, SymbiYosys,
Verible, Python 3.11 with NumPy and SciPy (`dv/model/requirements.txt`).
`.ci/run` installs the Python packages and runs the test command.

## Measured results

Results are filled in by the target that measured them.
