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

Release 1.0 runs end to end through the real top level with QPSK, CMA,
Viterbi-Viterbi, header lock with swap, quarter-turn and X/Y alignment, at
exactly two samples per symbol:

- DC removal and IQ estimation per polarization over all lanes, per-lane IQ
  correction, X/Y skew and AGC
- Gardner timing loop, cubic Farrow interpolator, gearbox and elastic buffer
  with slip reporting
- 2x2 T/2-spaced butterfly of 8 to 24 taps, pruned gradient over 4 to 32
  positions, centroid control, tap snapshot and load
- fourth-power frequency loop, Viterbi-Viterbi phase recovery with a window
  of 8 to 64 symbols
- superframe lock, realignment after slips, QPSK LLRs, 16-beat output FIFO
  with abort and discontinuity flags
- acquisition state machine, counters and interrupt, APB4 registers with
  shadow commit at a superframe start

Since then the design has gained the following first-release changes:

- after frame lock the blind IQ estimate leaves out the blocks near the
  superframe header
- complex products of dl_mimo and dl_grad with three real multipliers, and
  clock gates on the rarely loaded banks of both units (ungated with
  `DL_NO_CLOCK_GATING`)

The following parts of the second release are built and unit-tested. Their
unit testbenches compare with the bit-true model, except the data-aided
frequency loop, whose testbench log was replayed through the model by hand
(`dv/model/foe_check.py`, not yet in a make target). The testbench transmitter now sends 16QAM and 64QAM as
well, but the top-level QAM tests have not yet all run on the RTL (see
`doc/known_issues.rst`):

- blind phase search over 32 test phases for 16QAM and 64QAM (and for QPSK
  when `CPR.BPS` is set)
- RDE and decision-directed LMS errors, with the mode chosen per format and
  acquisition state
- 16QAM and 64QAM acquisition states in dl_mon, with lock tests for RDE
  (mean error magnitude) and data-aided frequency recovery
- data-aided frequency estimate for 16QAM and 64QAM, a coarse estimate from
  the header and pilot tracking
- cycle-slip detection at the pilots (a cone around each quadrant centre)
  and correction through the segment buffer, counted per polarization in
  `CNT_CSLIP`
- Gray max-log LLRs for 16QAM and 64QAM in dl_demap, with the format taken
  per block

Every known limitation and feature not yet built is listed in
`doc/known_issues.rst`.

## Builds

| Build | Define | LANES | MAX_TAPS | File list |
|---|---|---|---|---|
| Full | (none) | 64 | 24 | `rtl/dl_full.f` |
| Reduced (layout, most tests) | `DL_REDUCED` | 8 | 8 | `rtl/dl_reduced.f` |

## Build and test

The test command, which CI runs, is:

```
make lint elab coverage mutants
```

`make coverage` runs the whole regression of `make test` with Verilator
coverage instrumentation and then reports line, branch, toggle and
functional coverage, so CI runs every test once.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, waivers in `rtl/lint_waivers.vlt` |
| `make elab` | Yosys (`read_slang`) reads the reduced build and fails on a latch, loop, undriven or multiply driven net (`make elab-full` for the full build) |
| `make test` | Every test of `dv/tests.txt`: unit testbenches, top-level tests, model self-tests and the shorter proofs |
| `make coverage` | `make test` instrumented, then `scripts/coverage_report.py` with the exclusions and holes of `dv/coverage` |
| `make unit-<name>` | One unit testbench from `dv/unit/<name>` |
| `make formal` | Every SymbiYosys proof of `dv/formal/proofs.txt` |
| `make mutants` | The mutant rows of `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy) |
| `make targets` | Full-build targets and long model replays of `dv/targets.txt` |
| `make penalty`, `make penalty-target` | Stage losses and the QPSK penalty target with the bit-true and floating-point models |
| `make synth-<unit>`, `make synth-top`, `make pnr UNIT=<unit>` | ASAP7 unit synthesis, bottom-up dl_top timing and layout (`syn/README.md`) |

Tools: Verilator 5.052, slang, Yosys with the slang front end, SymbiYosys,
Verible, Python 3.11 with NumPy and SciPy (`dv/model/requirements.txt`).
`.ci/run` installs the Python packages and runs the test command.

## Measured results

Each figure names the target that measured it. Figures marked "by hand" were
taken with the same test and plusargs that the target runs, outside the
target.

| Figure | Value | Target |
|---|---|---|
| Regression | 48 of the 54 rows of `dv/tests.txt` passed (`top_tracking_red`, listed as KI-4, among them) and five failed as listed (KI-2, KI-40, KI-41, KI-42, KI-43). `top_qam16` failed its LLR sign check because the check also counted the pairs still in the output FIFO at the end of the run; the check was corrected and passed on the same run folder (10,140 pairs) | `make coverage` |
| Bit-true match, reduced build | LLR beats and tap snapshots equal to the model in smoke, backpressure, reset_dp, dr6, dr7, dr1, slip_slow, slip_fast, dr2_shift, dr7_burst and dr8_pilot | `make test` |
| Bit-true match, full build | smoke, backpressure, dr7 and reset_dp with 64-symbol groups equal to the model; reset_dp with 16-symbol groups equal to the model but failing its abort check (KI-27), by hand | `make targets` (`top_*_full`) |
| Latency, input sample to LLR, reduced build | 125 to 126 cycles at every tap count, window and N_samp of the build (target 200) | `make test` (`top_latency`) |
| Latency, full build | 91 to 92 cycles in all modes tried (target 200), by hand | `make targets` (`top_latency_full`) |
| Throughput, full build | 1,048,576 symbols in 32,768 cycles, 32.0 symbols per clock, no slip or drop, BER 1.07e-3, by hand | `make targets` (`top_throughput_full`) |
| Tracking, full build, QPSK at 7 dB, 2^21 bits, 100 krad/s, step shift 10 | BER rise from -2.4 % to +11.2 % over all 75 points (target 10 %), above 10 % at 9 points, all on stimulus seed 1 (KI-5); BER at rest 1.09e-3 to 1.38e-3, within the test's bound, by hand | `make targets` (`top_tracking_n*_s*`) |
| Tracking, reduced build, same rotation per symbol, step shift 10 | BER 1.73e-3 at rest and 1.70e-3 at 12,500 rad/s | `make test` (`top_tracking_red_sym`) |
| Penalty, QPSK, BER 1e-3, impaired link | bit-true model 0.04 dB from the floating-point model (target 0.5 dB), floating-point model 0.34 dB from the AWGN curve | `make penalty-target` |
| Penalty, 16QAM, BER 1e-3, impaired link, no frequency offset, CMA radius of the sent superframe | bit-true model 11.12 dB, floating-point model 10.91 dB (0.21 dB, target 0.5 dB), AWGN curve 10.52 dB | `make penalty-target-16qam` |
| Penalty, 64QAM, same link | missed: bit-true model 17.35 dB, floating-point model 16.05 dB (1.31 dB, target 0.5 dB), AWGN curve 14.77 dB (KI-40) | `make penalty-target-64qam` |
| Bit-true match, 16QAM, reduced build | LLR beats and tap snapshots equal to the model (2,537 checks), BER 2.5e-3 at the test's Eb/N0 | `make test` (`top_qam16`) |
| Stage losses at 7 dB | at most 0.01 dB per fixed-point stage | `make penalty` |
| BER at rest, full build, 7 dB, N_samp 32, step shift 10 | bit-true model 1.12e-3 with CMA and 1.8e-3 with DD-LMS forced in tracking, against the tracking test's bound of 3.86e-3 | `make rest-loss` |
| Blind phase search word lengths | 0.01 dB (16QAM) to 0.04 dB (64QAM, worst static phase) of Eb/N0 against a floating-point search | `make model-bps` |
| Coverage | 96.3 % of RTL lines, 93.6 % of branches (goal 90 %), 88.0 % of toggles; 25 of 32 functional bins hit, the 7 holes listed with reasons in `dv/coverage/holes.txt` (KI-34) | `make coverage` |
| Mutants | 66 rows, at least four per unit: 54 killed, 11 proved equivalent with eqy, M29 not killed (KI-6), in 9.1 minutes on eight cores | `make mutants` |
| Proofs | gearbox invariants, NCO bounds, update landing at n + D, shadow commit: all 13 proofs pass. `formal_interp_plain` took 34 minutes and `formal_interp_bmc` 59 minutes on a loaded host, so these two run in `make formal` only | `make formal` |

Synthesis runs per unit with Yosys and the slang front end for ASAP7, timed
at the slow corner at 360 MHz before placement (ideal clock, no wire delay),
with the reset and step nets excluded as the constraint file explains. The
RAM wrappers place ASAP7 register-file macros for every array over 4,096 bits,
and the flow reads them as library cells (`syn/README.md`, section 5). The
results of the RTL of this release are listed in the following table.

| Unit | Build | Cells | Worst slack (ps) | Target |
|---|---|---|---|---|
| dl_ted | reduced | 50,525 | +1,232, no failing endpoint | `make synth SYN_BUILD=reduced` |
| dl_err | reduced | 91,741 after mapping | not timed, the one-hour limit stopped the run while it wrote the netlist | `make synth SYN_BUILD=reduced` |

The other ten units have no figures for this release. The build host was
short of memory and loaded above 40 on eight cores while these runs were
made, so dl_err took an hour where about three minutes are usual, and the
other units were not run. dl_ingress and dl_grad with its macros have no
synthesis figures yet. No unit was synthesized at full size.
`SYN_BUILD=slice` (16 lanes with the full build's 24 taps) elaborates but has
not been synthesized.

The figures of an earlier RTL, before the shorter equalizer and dl_foe
pipelines, blind phase search and the RAM macros, are kept in the following
table for scale. Arrays larger than the flow then accepted were cut to one row,
so the dl_grad delay line, the dl_frame segment buffer and the full-build
output FIFO are missing from them.

| Unit | Build | Cells, earlier RTL | Worst slack (ps), earlier RTL |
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

`make synth-top` builds dl_top bottom up for whole-block timing. The glue is
synthesized with the units as black boxes and linked in OpenSTA with the unit
netlists, and the block is timed flat, so the paths between units are timed.
`make synth-top SYN_BUILD=reduced` ran with dl_ted as the only unit netlist
and the other eleven units linked as black boxes, so it failed as intended,
and there is no worst slack of dl_top and no figure for a path between units.
Yosys merges the step replica flops of the glue into one per replicator, so
the glue netlist does not yet keep the replication.

`make pnr UNIT=csr` took dl_csr of the reduced build through placement, CTS
and global route. Detailed routing was resumed from the global-route database
and stopped again in its first iteration, at 10 % with no violation counted,
when the build host ran short of memory, so there is no DRC count. The reduced
dl_top (about 2.2 million cells) is not laid out, because the build host
routes about 30,000 cells an hour. The layout figures are those of the
global-route database, read again by `make pnr-report UNIT=csr`. They are
listed in the following table and in the Implementation chapter of the
datasheet.

| Figure, dl_csr after global route | WC | BC | Target |
|---|---|---|---|
| Worst setup slack | +476 ps | +1,060 ps | `make pnr-report UNIT=csr` |
| Worst hold slack | +0.1 ps | +0.9 ps | `make pnr-report UNIT=csr` |
| Total power | 3.19 mW | 5.14 mW | `make pnr-report UNIT=csr` |
| Cell area, utilization | 3,998 µm², 40 % | | `make pnr-report UNIT=csr` |

The dl_csr netlist after global route, started from X in Icarus, left reset
with every output known and matched the RTL on all 1,028 cycles of `top_regs`
after reset (`make gate UNIT=csr GATE_NETLIST=<results>/5_1_grt.odb.v`).

CI runs `make lint elab coverage mutants`. On an eight-core machine lint,
elaboration and the instrumented regression took 33 minutes and the mutants
8.5 minutes, against an aim of half an hour. Most of the regression time is
the compile of the instrumented top-level testbench.
