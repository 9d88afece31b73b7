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

- DC removal and IQ estimation per polarization over all lanes (leaving out
  the blocks near the superframe header after frame lock), per-lane IQ
  correction, X/Y skew and AGC
- Gardner timing loop, cubic Farrow interpolator, gearbox and elastic buffer
  with slip reporting
- 2x2 T/2-spaced butterfly of 8 to 24 taps with three-multiplier complex
  products, pruned gradient over 4 to 32 positions, centroid control, tap
  snapshot and load
- fourth-power frequency loop, Viterbi-Viterbi phase recovery with a window
  of 8 to 64 symbols
- superframe lock, realignment after slips, QPSK LLRs, 16-beat output FIFO
  with abort and discontinuity flags
- acquisition state machine, counters and interrupt, APB4 registers with
  shadow commit at a superframe start
- clock gates on the step-loaded and rarely loaded register banks of every
  unit through one wrapper, which synthesis maps to the ASAP7 integrated
  clock-gate cell (ungated build with `DL_NO_CLOCK_GATING`)

The second release is built in the same top level and runs end to end with
16QAM. Its parts are:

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
- Gray max-log LLRs for 16QAM and 64QAM in dl_demap
- format changes under traffic selected per lane and output ahead of the
  X/Y alignment, from the superframe start that dl_frame publishes

64QAM does not yet meet its targets: the bit-true penalty is 1.31 dB, the
reduced build reaches tracking with a 64QAM stream but at a BER of 0.22, and
a change from QPSK to 64QAM in tracking leaves the equalizer at the QPSK
amplitude. These and every other known limitation are listed in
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
target. Figures marked "earlier RTL" were measured before the clock gates
outside the equalizer, the multiplier changes of dl_cpr, dl_foe and
dl_interp and the per-lane format select. The gated and ungated builds and
the changed multipliers give identical outputs in their unit testbenches, and
the latency constants did not change, but these figures were not measured
again.

| Figure | Value | Target |
|---|---|---|
| Regression | 66 of the 69 rows of `dv/tests.txt` passed (`top_tracking_red`, listed as KI-4, among them) and three failed as listed (KI-2, KI-40, KI-42) | `make coverage` |
| Bit-true match, reduced build | LLR beats and tap snapshots equal to the model in smoke, backpressure, reset_dp, dr6, dr7, dr1, slip_slow, slip_fast, dr2_shift, dr7_burst, dr8_pilot, frame_loss, qam16, cycle_slip and fmt_switch | `make test` |
| Gated and ungated builds, reduced | identical LLR beats, snapshots and input files in smoke and nine other top-level rows, by hand; every unit testbench passes in both builds | `make test` (`top_smoke_ungated`, `unit_*_ungated`) |
| Bit-true match, full build | smoke, backpressure, dr7 and reset_dp with 64-symbol groups equal to the model (earlier RTL); qam16 passes with BER 2.24e-3 within its bound of 4.39e-3; qam64 equal to the model but above its BER bound (KI-40), by hand | `make targets` (`top_*_full`) |
| Equalizer loop, full build | 73,788 values of errors, taps and banks equal to the model, earlier RTL | `make targets` (`unit_eq_full`) |
| Latency, input sample to LLR, reduced build | 125 to 126 cycles at every tap count, window and N_samp of the build (target 200) | `make test` (`top_latency`) |
| Latency, full build | 91 to 92 cycles in all modes tried (target 200), by hand, earlier RTL | `make targets` (`top_latency_full`) |
| Throughput, full build | 1,048,576 symbols in 32,768 cycles, 32.0 symbols per clock, no slip or drop, BER 1.07e-3, by hand, earlier RTL | `make targets` (`top_throughput_full`) |
| Tracking, full build, QPSK at 7 dB, 2^21 bits, 100 krad/s, step shift 10 | BER rise from -2.4 % to +11.2 % over all 75 points (target 10 %), above 10 % at 9 points, all on stimulus seed 1 (KI-5); BER at rest 1.09e-3 to 1.38e-3, within the test's bound, by hand, earlier RTL | `make targets` (`top_tracking_n*_s*`) |
| Tracking, reduced build, same rotation per symbol, step shift 10 | BER 1.73e-3 at rest and 1.70e-3 at 12,500 rad/s | `make test` (`top_tracking_red_sym`) |
| Penalty, QPSK, BER 1e-3, impaired link | bit-true model 0.04 dB from the floating-point model (target 0.5 dB), floating-point model 0.34 dB from the AWGN curve | `make penalty-target` |
| Penalty, 16QAM, BER 1e-3, impaired link, no frequency offset, CMA radius of the sent superframe | bit-true model 11.12 dB, floating-point model 10.91 dB (0.21 dB, target 0.5 dB), AWGN curve 10.52 dB | `make penalty-target-16qam` |
| Penalty, 64QAM, same link | missed: bit-true model 17.35 dB, floating-point model 16.05 dB (1.31 dB, target 0.5 dB), AWGN curve 14.77 dB (KI-40) | `make penalty-target-64qam` |
| Stage losses at 7 dB | at most 0.01 dB per fixed-point stage | `make penalty` |
| BER at rest, full build, 7 dB, N_samp 32, step shift 10 | bit-true model 1.12e-3 with CMA and 1.8e-3 with DD-LMS forced in tracking, against the tracking test's bound of 3.86e-3 | `make rest-loss` |
| Blind phase search word lengths | 0.01 dB (16QAM) to 0.04 dB (64QAM, worst static phase) of Eb/N0 against a floating-point search | `make model-bps` |
| Coverage | 97.4 % of RTL lines, 93.0 % of branches (goal 90 %), 87.3 % of toggles; 35 of 42 functional bins hit, the 7 holes listed with reasons in `dv/coverage/holes.txt` (KI-34) | `make coverage` |
| Mutants | 66 rows, at least four per unit: 55 killed, 11 proved equivalent with eqy | `make mutants` |
| Proofs | gearbox invariants, NCO bounds, update landing at n + D, shadow commit: all 13 proofs pass. `formal_interp_plain` and `formal_interp_bmc` take 30 to 60 minutes, so these two run in `make formal` only | `make formal` |
| Top-level testbench build, reduced, coverage on | about 5 minutes (was about 40 minutes with every test in one process and the run-once files at -O1), by hand | `make coverage` |

## Implementation

Synthesis runs per unit with Yosys and the slang front end for ASAP7, timed
at the slow corner at 360 MHz before placement (ideal clock, no wire delay),
with the reset and step nets excluded as the constraint file explains. The
RAM wrappers place ASAP7 register-file macros for every array over 4,096 bits,
and the flow reads them as library cells (`syn/README.md`, section 5). The
results on this release's RTL are listed in the following table.

| Unit | Build | Cells | Worst slack (ps) | Target |
|---|---|---|---|---|
| dl_csr | reduced | 23,850; 22,183 with the clock-gate cells | +854; +957 with the clock-gate cells, no failing endpoint | `make synth-csr` |
| dl_mon | reduced | 28,807 | +507, no failing endpoint | `make synth-mon` |
| dl_frame | reduced | 68,907 | +864, no failing endpoint, before the slip decisions were restructured | `make synth-frame` |
| dl_interp | reduced | 182,673 | +721, no failing endpoint | `make synth-interp` |
| dl_foe | reduced | 190,707 | +843, no failing endpoint | `make synth-foe` |
| dl_frame | full | 414,170 | -4,346, 672 failing endpoints, all in the slip decisions, before they were restructured | `make synth-frame SYN_BUILD=full` |
| dl_frame_slip alone | full | 36,726 | -209 with every input charged 555 ps (worst logic path 2,407 ps, was 7,116 ps) | `make synth-frame_slip SYN_BUILD=full` |

The other units (dl_ingress, dl_ted, dl_interp before its change, dl_mimo,
dl_err, dl_grad, dl_cpr, dl_demap) have no figures on this RTL, because their
runs did not finish on the shared build host in the time available (the
second dl_cpr run was still in technology mapping at its 50-minute limit),
and
`make synth-top` (whole-block timing of dl_top from the unit netlists) has
not run on this RTL. The figures of an earlier RTL (dl_ted 50,525 cells,
+1,232 ps; dl_mimo 582,011 and dl_grad 536,776 cells before their
three-multiplier products) and the reasons are in the Implementation chapter
of the datasheet. These misses are listed as KI-21.

`make pnr UNIT=csr` took dl_csr of the reduced build through placement, CTS
and global route in three runs. Each time detailed routing stopped in its
first iteration, twice when the host ran out of memory and once at 50 % with
1,707 violations still open after 24 minutes at 8 GB, so there is no DRC
count. The figures of the global-route database are listed in the following
table.

| Figure, dl_csr after global route | WC | BC | Target |
|---|---|---|---|
| Worst setup slack | +488 ps | +1,078 ps | `make pnr-report UNIT=csr` |
| Worst hold slack | +0.3 ps | +0.3 ps | `make pnr-report UNIT=csr` |
| Total power | 3.20 mW | 5.17 mW | `make pnr-report UNIT=csr` |
| Cell area, utilization | 3,830 µm², 41 % | | `make pnr-report UNIT=csr` |

The dl_csr netlist after global route, started from X in Icarus, left reset
with every output known and matched the RTL on all 1,058 cycles of `top_regs`
after reset (`make gate UNIT=csr GATE_NETLIST=<results>/5_1_grt.odb.v`).
One attempt at the whole reduced dl_top (`make pnr UNIT=top`, about 2.2
million cells) under a 12 GB address-space limit ran its synthesis step for
17 minutes and was stopped when the host ran short of memory. No other unit
has been laid out.

CI runs `make lint elab coverage mutants`. On an eight-core machine lint,
elaboration, the instrumented regression and the mutants took 24.5 minutes in
all, against an aim of half an hour.
