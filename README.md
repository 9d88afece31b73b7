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
| `make synth-<unit>` | ASAP7 synthesis and slow-corner timing of one unit (`SYN_BUILD=reduced` or `full`), see `syn/README.md` |
| `make pnr` | ASAP7 layout of dl_top of the reduced build, or of one unit with `UNIT=<unit>`, and its two-corner summary |
| `make gate UNIT=<unit>` | Replay of a top-level test at the boundary of the unit's routed netlist in Icarus, starting from X |

Tools: Verilator 5.052, slang, Yosys with the slang front end, SymbiYosys,
Verible, Python 3.11 with NumPy and SciPy (`dv/model/requirements.txt`).
`.ci/run` installs the Python packages and runs the test command.

## Measured results

Each figure names the target that measured it. Figures marked "by hand" were
taken with the same test and plusargs that the target runs, outside the
target, and have not been repeated on the final RTL.

| Figure | Value | Target |
|---|---|---|
| Regression | every test of `dv/tests.txt` passes except the three listed as known issues | `make test` |
| Bit-true match | LLR beats and tap snapshots equal to the model in smoke, backpressure, DP_RESET, DR-1, DR-6 and DR-7 runs (reduced build) | `make test` |
| Latency, input sample to LLR, reduced build | 136 to 137 cycles in every mode of this release (target 200) | `make test` (`top_latency`) |
| Latency, full build | 101 to 102 cycles in all five modes tried (target 200) | `make targets` (`top_latency_full`), by hand |
| Tracking, full build, QPSK at Eb/N0 7 dB, 2^21 bits, 100 krad/s | BER rise of 8.2 % at N_samp 8, 10.8 % at 16, 10.4 % at 32 on seed 1 (target 10 %); BER at rest above the AWGN bound | `make targets` (`top_tracking_n*`), by hand |
| Mutants | 38 of 52 killed, 10 proved equivalent with eqy, 4 not killed, in 43 min at `JOBS=4` on a shared machine. M28 then moved to the vote testbench, which kills it, so 3 remain (known issue KI-6) | `make mutants`, then `scripts/run_mutants.py --only M28` |
| Proofs | gearbox invariants, NCO bounds, update landing at n + D, shadow commit | `make formal` |

Synthesis ran per unit on the reduced build with Yosys and the slang front
end for ASAP7, timed at the slow corner at 360 MHz before placement (ideal
clock, no wire delay), with the reset and step nets excluded as the constraint
file explains. Arrays larger than the flow accepts were cut to one row, so the
dl_grad delay line, the dl_frame segment buffer and the full-build output FIFO
are missing from the counts. dl_ingress did not finish on a loaded machine.

| Unit | Build | Cells | Worst slack (ps) |
|---|---|---|---|
| dl_ted | reduced | 87,578 | +1605 |
| dl_interp | reduced | 182,416 | +551 |
| dl_mimo | reduced | 582,011 | +947 |
| dl_err | reduced | 90,318 | +1296 |
| dl_grad | reduced | 536,776 | +1528 |
| dl_foe | reduced | 166,859 | +1087 |
| dl_cpr | reduced | 296,876 | +1547 |
| dl_frame | reduced | 60,700 | +1418 |
| dl_demap | reduced | 35,398 | +1642 |
| dl_mon | reduced | 34,283 | +1310 |
| dl_csr | reduced | 26,115 | +950 |
| dl_csr | full | 39,855 | +634 |
| dl_mon | full | 126,252 | +1294 |
| dl_demap | full | 209,049 | +1644 |

These figures come from `make synth-<unit>` (`syn/synth.mk`) on the RTL of
about 13:30, before the last dl_foe change and before the RAM wrappers placed
macros. The wrappers now place ASAP7 register-file macros for every array over
4,096 bits (nine `fakeregfile_64x64` for the reduced dl_grad delay line), and
the flow reads them as library cells (`syn/README.md`, section 4). A new
`make synth-grad SYN_BUILD=reduced` with the macros reached ABC mapping and was
stopped by its time limit after 38 minutes on a loaded host, and dl_ingress
was not run again, so both have no figures.

`make pnr UNIT=csr` took dl_csr of the reduced build through placement, CTS
and global route. Detailed routing was stopped in its first iteration with
3,242 open violations because it could not finish in the session, so there is
no DRC count. The reduced dl_top (about 2.2 million cells) was not laid out
and not synthesized whole, because the build host routes about 30,000 cells
an hour. The layout figures are listed in the following table and in the
Implementation chapter of the datasheet.

| Figure, dl_csr after global route | WC | BC | Target |
|---|---|---|---|
| Worst setup slack | +476 ps | +1,060 ps | `make pnr-report UNIT=csr` |
| Worst hold slack | +0.1 ps | +0.9 ps | `make pnr-report UNIT=csr` |
| Total power | 3.19 mW | 5.14 mW | `make pnr-report UNIT=csr` |
| Cell area, utilization | 3,998 µm², 40 % | | `make pnr-report UNIT=csr` |

The dl_csr netlist after global route, started from X in Icarus, left reset
with every output known and matched the RTL on all 1,028 cycles of `top_regs`
after reset (`make gate UNIT=csr GATE_NETLIST=<results>/5_1_grt.odb.v`).

CI runs `make lint elab test mutants`. On an eight-core machine it takes
longer than the ten-minute aim, mostly for the top-level compile and the
mutant runs.
