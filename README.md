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
- Gardner timing loop, six-tap Farrow interpolator, gearbox and elastic buffer
  with slip reporting
- 2x2 T/2-spaced butterfly of 8 to 24 taps with three-multiplier complex
  products, pruned gradient over 4 to 32 positions that move across the
  block with the block number, centroid control, tap snapshot and load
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
- data-aided frequency estimate for 16QAM and 64QAM, a coarse estimate
  from header products weighted as a least-squares phase slope and summed
  over 1 to 16 headers (`FOE_LOOP.HDR_AVG`), and pilot tracking
- a settled-frequency tag set by two lock windows in a row whose mean
  frequency moved by at most `B` and whose mean detector error is within
  `2B` (`FOE_LOOP.LOCK_TH`, `LOCK_LEN`): QPSK leaves ACQ_FRAME only once the
  frequency has settled, and dl_frame releases its output only from a
  superframe whose quarter-turn anchor was formed from settled headers
- ACQ_CMA ends only after a separation decision that found the equalizer
  outputs separated
- cycle-slip detection at the pilots (a cone around each quadrant centre)
  and correction through the segment buffer, counted per polarization in
  `CNT_CSLIP`
- Gray max-log LLRs for 16QAM and 64QAM in dl_demap
- format changes under traffic selected per lane and output ahead of the
  X/Y alignment, from the superframe start that dl_frame publishes

Every format is placed at one reference power, 32,768 LSB² of mean data
power at the equalizer output, with header and pilot symbols on the QPSK ring
of that power, so the AGC and CMA hold the same gain for every format and a
format change in tracking needs no gain step. Slicing, RDE rings, DD-LMS
decisions, phase search distances and LLR scaling use constant tables of that
grid. A corrected 16QAM or 64QAM symbol carries the decision of its own grid,
and the estimator that is not selected is operand-isolated. The DC estimate
leaves out the blocks near the superframe header once the frame is locked, as
the IQ estimates do, so it does not learn the mean of the repeated header. At
the first lock after reset it keeps the front-end offset learnt during
acquisition and shortens its leak for a while to shed the header mean taken
in before. Only where the zones leave fewer than 64 samples per superframe
(L = 96 in the reduced build) is it cleared instead.

Parts of the third release are built and run at the top level of the reduced
build:

- 2.0 to 2.5 samples per symbol (2.0, 2.25, 2.37 and 2.5 tested) with the
  sample clock 100 ppm off and front-end gaps, in QPSK, 16QAM and 64QAM,
  with carrier offsets of the full range relative to the symbol rate
- the timing loop held at its limit and cleared in a stopped loop, with the
  clamp flagged and acquisition restarted through its timeout
- the frequency loop clipped at the range of its detector and cleared
  between acquisition attempts, with the clamp flagged where the offset
  drives the loop to the clip
- the singularity guard of dl_grad, which rebuilds the Y filters from the X
  filters at a named block and counts the event
- settings committed in tracking, each reset alone in mid-traffic, and a
  datapath reset between a frame-structure commit and its landing
- a start-up sequence for the acquisition of every format (Monitor
  specification), with which the full build reaches the first beat within
  2^17 symbols with 500 MHz at 2.5 samples per symbol in QPSK and 64QAM at
  both signs of the offset and in 16QAM at the negative one

The rate, frequency, latency, range-limit and acquisition rows also run on
the full build, in `make targets`.

The penalty targets are met at 0.01 dB (QPSK), 0.06 dB (16QAM) and 0.21 dB
(64QAM). 64QAM shows a BER floor after a format change at short superframes
(KI-50). The third release's acquisition target is met in every format at
both signs of the offset on this RTL, each on one stimulus seed. 16QAM at
+0.0543 of the symbol rate, where earlier RTL needed three attempts, met it
with 9 % to spare and stays listed (KI-58, KI-100). 64QAM at 2.0
samples per symbol and Es/N0 30 dB has no bit error in 1,218,672 to
1,242,108 bits with the sample clock 65 ppm fast or slow, 100 ppm fast or on
time (KI-210, `make targets`, `top_kernel_*_full`), and its penalty with the
clock 100 ppm fast is 0.10 dB (`make penalty-64qam-200-ppm`). These and
every other known limitation are listed in `doc/known_issues.rst`.

## Builds

| Build | Define | LANES | MAX_TAPS | File list |
|---|---|---|---|---|
| Full | (none) | 64 | 24 | `rtl/dl_full.f` |
| Reduced (layout, most tests) | `DL_REDUCED` | 8 | 8 | `rtl/dl_reduced.f` |

## Build and test

CI runs the targets `lint`, `elab`, `coverage` and `mutants`. Lint and
elaboration only read the sources, so `.ci/run` starts them side by side:

```
make --jobs=3 --output-sync=target lint elab
make coverage mutants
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
| `make synth`, `make synth-<unit>`, `make synth-top` | ASAP7 synthesis of every unit of the reduced build (one unit, or bottom-up dl_top timing), failing on a unit that misses 360 MHz (`syn/README.md`) |
| `make pnr`, `make pnr UNIT=<unit>` | Layout of every unit (or one) from its `make synth` netlist, failing on any unit that misses the layout checks (`syn/README.md`) |

Tools: Verilator 5.052, slang, Yosys with the slang front end, SymbiYosys,
Verible, Python 3.11 with NumPy and SciPy (`dv/model/requirements.txt`),
and ccache where it is available. `.ci/run` installs the Python packages and
ccache and runs the test command.

Every Verilator build compiles through ccache when it is installed, with the
cache in `build/ccache`. The mutant copies are hashed relative to the folder
that holds them, so a mutant build recompiles only the generated files that
its fault changes. Without ccache the builds run uncached with the same
results, and `.ci/run` says so in its log.

`.ci/run` sets the job count to one per 4 GB of available memory, at most
one per core, and prints the lowest free disk and available memory of the
run at its end. The top-level rows only run a built testbench and the
model, so they may take one job per core (`RUN_JOBS`). With `TIDY=1` every
finished row keeps its log and its coverage data, compressed, and a linked
top-level testbench keeps only its executable. A failed row or build prints the last lines of its log.

`scripts/run_tests.py` starts the top-level builds first and then runs the
rows longest first, and `scripts/run_mutants.py` starts the top-level row
first with every job. A row listed as a known failure (KI-<n>) names in
`fails="<regex>"` the failed check that its log must show. It counts as a
known failure only when it built, ran to its end and failed that check
alone, so a time-out, a build error, an assertion or any other failed check
fails the run.

## Measured results

Each figure names the target that measured it. Figures marked "by hand" were
taken with the same test and plusargs that the target runs, outside the
target. Figures marked "earlier RTL" were measured before the clock gates
outside the equalizer, the multiplier changes of dl_cpr, dl_foe and
dl_interp, the per-lane format select and the reference-power grid. The gated and ungated builds and
the changed multipliers give identical outputs in their unit testbenches, and
the latency constants did not change, but these figures were not measured
again.

Every full-build top-level row of `make targets` (212 rows) was run on RTL
dfed44c, by hand: 202 passed, among them `top_fmt_offset_0_full` and
`top_acq_full_16qam`, which are listed as KI-285 and KI-100. Seven failed as
listed (KI-14, KI-302 twice, KI-330 twice and KI-334 twice), and
`top_qam64_full`, `top_fmt_offset_m16_full` and `top_fmt_offset_p16_full`,
which passed before the DC estimate kept its mean through the first lock,
failed (KI-336). The steady-phase rows added since (KI-302, KI-301) were run
on the same RTL. The unit, penalty and reduced rows of `make targets` were not
run again. The figures in the following table that are not marked "this RTL"
are of earlier RTL.

| Figure | Value | Target |
|---|---|---|
| Regression | In `make coverage` of `.ci/run` on a clean clone of this tree, 171 of the 181 rows of `dv/tests.txt` passed (among them four rows listed as known issues, KI-4, KI-301, KI-51 and KI-71), and 10 failed as listed, each on its recorded check (KI-2, KI-50, KI-51, KI-60, KI-301 twice, KI-330 twice, KI-333 and KI-334) | `make test` |
| Bit-true match, reduced build | LLR beats and tap snapshots equal to the model in every top-level row that compares, among them the QAM, format-change, rate, frequency, acquisition, reconfiguration, reset and singularity rows | `make test` |
| Gated and ungated builds, reduced | identical LLR beats, snapshots and input files in smoke and nine other top-level rows, by hand; every unit testbench passes in both builds | `make test` (`top_smoke_ungated`, `unit_*_ungated`) |
| Bit-true match, full build | smoke, backpressure, dr7 and reset_dp with 64-symbol groups equal to the model, qam16 with BER 2.24e-3 within 4.39e-3, by hand, all before the reference-power change | `make targets` (`top_*_full`) |
| Reconfiguration, reset and format offset, full build | every beat equal to the model in the seven reconfiguration, three reset and five format-offset rows. With the testbench's superframe-start estimate and mid-superframe wait corrected, the format-offset rows at -16, -1, +1 and +16 and the three reset rows pass, and the row at 0 fails on 2 bit errors (KI-285). reconf_eq and reconf_acq pass, with the slips counted in tracking equal to those of the model (two and none). By hand on the RTL before the six-tap kernel | `make targets` (`top_reconf_*_full`, `top_reset_*_full*`, `top_fmt_offset_*_full`) |
| Equalizer loop, full build | 73,788 values of errors, taps and banks equal to the model, earlier RTL | `make targets` (`unit_eq_full`) |
| Latency, input sample to LLR, reduced build | 125 to 126 cycles at every tap count, window and N_samp of the build (target 200) | `make test` (`top_latency`) |
| Latency, full build | 91 to 92 cycles in every mode of the test (target 200), by hand | `make targets` (`top_latency_full`) |
| Latency above 2.0 samples per symbol, full build | 91 to 93 cycles at 2.0 and 107 to 109 at 2.5 samples per symbol in every mode, QPSK and 16QAM, within the bound of the Interpolator specification, section 9.1, no restart, by hand | `make targets` (`top_rate_latency_250_full`, `top_rate_latency_250_16qam_full`) |
| Latency above 2.0 samples per symbol, reduced build | 124 to 126 cycles at 2.0 and 149 to 151 at 2.5 samples per symbol in every mode, within the bound of the Interpolator specification, section 9.1 | `make test` (`top_rate_latency_250_16qam`) |
| Acquisition, full build, 2.5 samples per symbol, 0.0543 of the symbol rate, start-up settings | first beat at +0.0543 and -0.0543 of the symbol rate (frame lock in parentheses), target 131,072 symbols: QPSK 82,735 (69,168) and 78,639 (54,884), 16QAM 119,597 (77,001) and 101,166 (62,717), 64QAM 119,597 (77,001) and 92,975 (62,717). With the sample clock 100 ppm off and random gaps: QPSK 74,503 and 72,492, 64QAM 119,591 and 90,915. No restart, BER from the first beat within its bound and every beat equal to the model in every row, stimulus seed 1, this RTL, by hand | `make targets` (`top_acq_full_*`, `top_acq_irq_full_*`, `top_acq_corner_full_*`) |
| Acquisition at a rotation by π/4, full build, mission corner, start-up settings | first beat within 131,072 symbols in the six mission-corner rows on this RTL, QPSK 80,683 and 88,866, 16QAM 95,011 and 103,209, 64QAM 88,866 and 103,209, no restart, BER within its bound and every beat equal to the model, by hand. On the RTL before the six-tap kernel all twelve rows met the target, and the BER was within its bound at Eb/N0 7, 10.5 and 14.8 dB and at Es/N0 14 and 20 dB, while 64QAM at Es/N0 26 dB missed it with 1.39e-4 and 1.60e-4 (KI-330), by hand | `make targets` (`top_acq_pol45_full_*`, `top_acq_pol45_esn0_full_*`) |
| Rate and frequency range, full build | 2.0, 2.25, 2.37 and 2.5 samples per symbol with the sample clock 100 ppm off and front-end gaps, offsets up to 500 MHz: every QPSK and 16QAM row and 64QAM at 2.5 within its BER bound, frequency estimate within 33 units of the offset, model match. 64QAM at 2.0 gives 2.17e-3 and 2.09e-3 against 3.92e-3, and at Es/N0 30 dB without gaps no bit error at 65 ppm fast and slow, 100 ppm fast and on time, with the six-tap kernel (KI-210). 64QAM at 2.25 passed with the six-tap kernel, 16QAM at 2.37 with the register reset values does not track (KI-14), by hand | `make targets` (`top_rate_*_full`, `top_freq_*_full`, `top_kernel_*_full`) |
| Range limits, full build | QPSK and 16QAM at 0.0651 of the symbol rate and 2.6 samples per symbol: clamp bit and interrupt or the alias as specified, restarts through the state timeouts, register port answering, snapshot equal to the model, by hand | `make targets` (`top_rate_limit_*_full`) |
| Acquisition, reduced build, same relative offset | first beat at +0.0543 and -0.0543 of the symbol rate: QPSK 8,486 and 7,974 symbols, 16QAM 16,166 and 15,654, 64QAM 13,862 and 15,654, model match; 64QAM within its BER bound by less than the count noise (KI-60) | `make test` (`top_acq_*`) |
| Throughput, full build | 1,048,576 symbols in 32,768 cycles, 32.0 symbols per clock, no slip or drop, BER 1.07e-3, by hand, earlier RTL | `make targets` (`top_throughput_full`) |
| Tracking, full build, QPSK at 7 dB, 2^21 bits, 100 krad/s, step shift 10 | BER rise from -6.7 % to +13.0 % over all 75 points (target 10 %), above 10 % at 2 points, N_samp 12 and 13 on stimulus seed 2, which rise by +9.7 % and +8.9 % on RTL 04e9b6d, before the six-tap kernel; the same two points and the nine seed-1 points that missed on the RTL before the header averaging rise by -1.1 % to +4.0 % over 2^23 bits (`top_tracking_long_*`); BER at rest 1.07e-3 to 1.32e-3, within the test's bound, by hand, RTL before the carried SNR floor of dl_mon | `make targets` (`top_tracking_n*_s*`, `top_tracking_long_*`) |
| Tracking, reduced build, same rotation per symbol, step shift 10 | BER 1.73e-3 at rest and 1.70e-3 at 12,500 rad/s | `make test` (`top_tracking_red_sym`) |
| Penalty, QPSK, BER 1e-3, impaired link, start-up settings | bit-true model 0.01 dB from the floating-point model (7.14 against 7.13 dB, target 0.5 dB) | `make penalty-target` |
| Penalty, 16QAM, BER 1e-3, impaired link, no frequency offset, start-up settings | bit-true model 11.01 dB, floating-point model 10.94 dB (0.06 dB, target 0.5 dB), AWGN curve 10.52 dB | `make penalty-target-16qam` |
| Penalty, 64QAM, same link | bit-true model 16.31 dB, floating-point model 16.11 dB (0.21 dB, target 0.5 dB), AWGN curve 14.77 dB | `make penalty-target-64qam` |
| Penalty, 64QAM, same link at 2.0 samples per symbol, sample clock 100 ppm fast | bit-true model 16.21 dB, floating-point model with a windowed-sinc interpolator 16.11 dB (0.10 dB, target 0.5 dB) | `make penalty-64qam-200-ppm` |
| Stage losses at 7 dB | at most 0.01 dB per fixed-point stage | `make penalty` |
| BER at rest, full build, 7 dB, N_samp 32, step shift 10, 2^20 bits | bit-true model 1.145e-3 with CMA, 1.147e-3 with RDE and 1.099e-3 with DD-LMS forced in tracking (DD-LMS factor 512), against the tracking test's bound of 3.86e-3 | `make rest-loss` (step shift 10 only) |
| Blind phase search word lengths | 0.01 dB (16QAM) to 0.04 dB (64QAM, worst static phase) of Eb/N0 against a floating-point search | `make model-bps` |
| Coverage | 98.9 % of lines, 93.1 % of branches and 86.4 % of toggles over the RTL, 121 of 141 cover bins hit, every empty bin listed with its reason in `dv/coverage/holes.txt`, in the clean-clone run of this tree | `make coverage` |
| Mutants | 84 rows, all in CI: 69 killed and 15 proved equivalent by eqy, no survivor without a proof. M19 and M37, which had survived and been proved by eqy before their lines went, came back with their original faults on the lines that now do the same job. M19 survives `unit_err` and is proved by `m19.eqy`, and M37 is killed by `unit_demap`. M89 left the table because it no longer builds, and the Verification chapter (Mutants) lists every row that left, moved or came back. M84 is proved under the void blocks that dl_cpr sends after a reset (KI-90), and M94 is killed only by the full-build `unit_eq_full` (KI-151). In `make mutants` of the clean-clone `.ci/run` of this tree every row ran in one pass: 69 killed and 15 proved equivalent. M41 is proved in the full build with one step for the lock controller and the output path, as in dl_top, and M71 in the reduced build only, with the zero weight of header symbol 0 as the rule of its input. M86 builds the reduced top-level testbench for `top_frame_relock` with every job of the stage and starts first. `top_frame_relock` kills it by its relock bound with thin margin (4,128 cycles against 4,000 in an earlier run). Deliberate test bugs, each applied to a copy | `make mutants` |
| Proofs | gearbox invariants, NCO bounds, update landing at n + D, shadow commit: all 13 proofs pass. `formal_interp_plain` and `formal_interp_bmc` take 30 to 60 minutes, so these two run in `make formal` only | `make formal` |
| Top-level testbench build, reduced, coverage on | about 5 minutes at eight jobs, by hand. 10.0 minutes and 14.4 CPU-minutes at four jobs, of which one output group took 7.5 minutes | `make top-build-reduced COVERAGE=1` |

The full-build rows with `+startup` (acquisition, range-limit and 2.5
samples per symbol rows, and the QAM rate rows but `top_rate_237_16qam_full`)
apply the start-up sequence of the Monitor specification. ACQ_TIME holds the dwells
64, 256, 1024, 256, 0 and 64 and the timeouts 1024, 2048, 0, 2048, 4096 and
2048 steps for ACQ_AGC to ACQ_FOE_DA, with ACQ_LOCK.RDE_WINDOW 8 and the
TED_LOOP shifts 8 and 14. FOE_LOOP takes the shifts 10 and 18 for QPSK, and
12 and 18 with HDR_AVG 3 for 16QAM and 64QAM at the default superframe of
2,048 symbols. For 16QAM and 64QAM the release dwell (ACQ_TIME[6] DWELL) is
192 steps, and INGRESS.DC_SHIFT 14 is committed once ERR_STATUS.TRACK is set,
which falls within the dwell.

## Implementation

Synthesis runs per unit with Yosys and the slang front end for ASAP7, timed
at the slow corner at 360 MHz before placement (ideal clock, no wire delay),
one run at a time under a memory limit. The RAM wrappers place ASAP7
register-file macros for every array over 4,096 bits (`syn/README.md`,
section 5). The figures are given per build, and a row is of the RTL of this
release unless its target names an earlier RTL. The wall times, peak memory,
worst paths and area breakdowns are in the Implementation chapter of the
datasheet.

The reduced build (8 lanes, 8 taps) is given in the following table.

| Unit       | Cells     | Worst slack (ps) | Failing endpoints | Target                                                                             |
|------------|-----------|------------------|-------------------|------------------------------------------------------------------------------------|
| dl_csr     | 22,315    | +1,103.2         | 0                 | `make synth-csr SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400`, RTL daf9c6c       |
| dl_mon     | 45,089    | +480.1           | 0                 | `make synth-mon SYN_BUILD=reduced SYN_MEM_GB=10`, RTL dfed44c                      |
| dl_ted     | 48,185    | +1,443.9         | 0                 | `make synth-ted SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400`, RTL daf9c6c       |
| dl_frame   | 60,061    | +813.6           | 0                 | `make synth-frame SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400`, RTL daf9c6c     |
| dl_frame   | 60,544    | +773.5           | 0                 | `make synth-frame SYN_BUILD=reduced SYN_MEM_GB=6`, RTL 0270b7b                     |
| dl_demap   | 78,817    | +1,573.3         | 0                 | `make synth-demap SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400`, RTL daf9c6c     |
| dl_err     | 87,249    | +1,119.9         | 0                 | `make synth-err SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400`, RTL daf9c6c       |
| dl_interp  | 274,996   | +477.8           | 0                 | `make synth-interp SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400`, RTL daf9c6c    |
| dl_foe     | 203,541   | +896.8           | 0                 | `make synth-foe SYN_BUILD=reduced SYN_MEM_GB=6 SYN_LIMIT=2400`, RTL dfed44c        |
| dl_ingress | 237,471   | +1,113.6         | 0                 | `make synth-ingress SYN_BUILD=reduced SYN_MEM_GB=10`, RTL dfed44c                  |
| dl_mimo    | 356,135   | +1,044.4         | 0                 | `make synth-mimo SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400`, RTL daf9c6c      |
| dl_grad    | 479,053   | +767.1           | 0                 | `make synth-grad SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400`, RTL daf9c6c      |
| dl_grad    | 457,871   | +729.6           | 0                 | `make synth-grad SYN_BUILD=reduced SYN_MEM_GB=9 SYN_LIMIT=9000`, RTL 57e16cb       |
| dl_cpr     | 1,064,272 | +942.5           | 0                 | `make synth-cpr-parts SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400`, RTL daf9c6c |

The rows of RTL daf9c6c other than those of dl_grad and dl_frame are of units
whose RTL has not changed since. dl_frame changed after daf9c6c, and its row
of RTL 0270b7b is of this release, as is the dl_grad row of RTL 57e16cb. The
runs of RTL 0270b7b of dl_csr, dl_mon, dl_ted, dl_demap, dl_err and dl_foe,
made as inputs of the layout, repeated the cells and worst slack of their
rows. Its run
took 36 minutes at a peak of 3.5 GB, where a run of the same RTL (dfed44c)
had stopped at the default limit of 3,600 s in ABC on a loaded host.

The slice build (16 lanes, 24 taps) is given in the following table.

| Unit       | Cells           | Worst slack (ps) | Failing endpoints | Target                              |
|------------|-----------------|------------------|-------------------|-------------------------------------|
| every unit | not synthesized |                  |                   | `make synth-<unit> SYN_BUILD=slice` |

The full build is synthesized by cross-lane structure and is given in the
following table.

| Design                       | Cells                | Worst slack (ps) | Failing endpoints | Target                                                        |
|------------------------------|----------------------|------------------|-------------------|---------------------------------------------------------------|
| dl_frame_slip, 32 lanes      | 36,726               | -209             | 627               | `make synth-frame_slip SYN_BUILD=full`                        |
| dl_cpr_unwrap, 32 symbols    | 6,305                | +1,702           | 0                 | `make synth-cpr_unwrap SYN_BUILD=full`                        |
| gradient tree, 8 groups of 4 | 1,236                | +1,398           | 0                 | `make synth-grad_tree SYN_BUILD=full`                         |
| dl_demap_pack, 32 slots      | 90,172               | +1,801           | 0                 | `make synth-demap_pack SYN_BUILD=full`                        |
| dl_cpr_min, 32 symbols       | stopped at its limit |                  |                   | `make synth-cpr_min SYN_BUILD=full`                           |
| dl_frame_search, 32 lanes    | stopped              |                  |                   | `make synth-frame_search SYN_BUILD=full`                      |
| dl_cpr_slide, 32 symbols     | not run              |                  |                   | `make synth-cpr_slide SYN_BUILD=full`                         |
| dl_interp_gbx, 66 lanes      | not run              |                  |                   | `make synth-interp_gbx SYN_BUILD=full`                        |
| dl_frame                     | 414,170              | -4,346           | 672               | `make synth-frame SYN_BUILD=full`, RTL before the slip rework |
| every other unit             | not run              |                  |                   | `make synth-<unit> SYN_BUILD=full`                            |

The slip decisions fail only because every input is charged 555 ps. Their
inputs come from flops with a clock-to-output of 112 ps, and with that input
delay the same netlist passes by 234 ps.

`make synth-top SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400` on RTL 7eedbd5
linked the eleven unit netlists of this release with the glue of dl_top
(2,478,147 cells) and timed the block flat at the slow corner in 332 seconds
at a peak of 8.2 GB. dl_grad was linked as a black box, so the target fails
and no path into or out of dl_grad is timed. No endpoint fails, and the worst
slack is +474.5 ps, inside dl_interp. The step replicators of the glue take
their reset from a flop of their own, kept apart from the datapath reset flop
that drives the unit resets, and no glue flop is among the 200 worst
endpoints (+847.7 ps and worse). The worst path between units has +1,711.9 ps
(`u_interp/u_gbx/start_seq[0]` to `u_mon/ctl.smp_pend`), and the worst paths
through a unit without a flop have +1,103.2 ps (dl_csr) and +2,083.2 ps
(dl_demap).

On RTL fd435a1 the header weighting of dl_foe_da (stage 7, which multiplies
each 21-bit header product by its 7-bit weight in the same cycle as the
known-symbol turn and the mask) has +1,306 ps on its worst path, from a
registered weight to `u_da/z_re_q[55]`, while the worst path of the unit
(+825 ps) runs from the input `ctl.foe_run` into the loop filter of
dl_foe_det.

The unit budgets assume that every unit output leaves a flop.
`make unit-outputs SYN_BUILD=reduced` fails on the RTL of this release,
because seven units have 24 output ports (900 bits) driven by logic, among
them `stat.demap_step` of dl_demap (from its input step), `regs.commit_done`
of dl_csr (from `stat.demap_step`) and `ctl.nv` of dl_mon. The per-unit slack figures
therefore do not bound the paths between units through these outputs, which
can hold about 1.4 periods of logic. The status and counter clears and the
tap cancels of dl_csr and the lock and clamp outputs of dl_ted leave flops
with unchanged cycle timing. The list is in the Implementation chapter (Unit
Outputs) and in KI-300.

`make synth` followed by `make pnr` lays out the reduced build unit by unit
with the stock flow, from one configuration and one constraint file
(`syn/README.md`, section 6). Each unit is laid out whole from its synthesis
netlist. The twelve units hold about 2.9 million cells after synthesis, so
dl_top is not laid out whole and its glue (the reset flops and the step
replicators) is not laid out. A unit passes when the flow finished with every
net routed, no route DRC violation, no negative setup or hold slack and no
slew or capacitance violation at WC and BC, at 360 MHz with separate minimum
and maximum delays on every port. `make pnr` fails if any unit misses.

The units laid out from the netlists of this release are given in the
following table. Each row is one `make pnr UNIT=<unit>` run, with eight
threads unless its target says otherwise. The routed netlist of each passing
unit was replayed from X against `top_smoke` (`make gate UNIT=<unit>
GATE_TEST=smoke`). The dl_foe row is timed on placement parasitics, because
its run was stopped after global route. Plain `make pnr` has not been run
over all twelve units. A first run of dl_mon and dl_frame side by side, with
four threads and a 12 GB cap each, ran out of memory in detailed routing.

| Unit     | Cells after synthesis | Result                     | Setup slack WC, BC (ps) | Hold slack WC, BC (ps) | Route DRC violations | Routed netlist on `top_smoke`    | Wall time, peak memory | Target                                                  |
|----------|-----------------------|----------------------------|-------------------------|------------------------|----------------------|----------------------------------|------------------------|---------------------------------------------------------|
| dl_csr   | 22,315                | pass                       | +636.1, +1,118.7        | +45.5, +33.3           | 0                    | equal on all 6,284 compared cycles | 52 min, 12.4 GB      | `make pnr UNIT=csr`                                     |
| dl_mon   | 45,089                | pass                       | +269.1, +1,311.5        | +12.0, +1.4            | 0                    | equal on all 6,284 compared cycles | 68 min, 15.6 GB      | `make pnr UNIT=mon`                                     |
| dl_ted   | 48,185                | pass                       | +1,207.9, +1,708.9      | +63.9, +33.2           | 0                    | equal on all 6,271 compared cycles | 50 min, 15.7 GB      | `make pnr UNIT=ted`                                     |
| dl_frame | 60,544                | out of memory in detailed routing | +108.6, +1,436.6 | +0.7, +0.2 | not routed | not replayed | 73 min, 21.9 GB | `make pnr UNIT=frame PNR_MEM_GB=22` |
| dl_foe   | 203,541               | stopped after global route | +271.1, +1,262.9        | +29.6, +0.1            | not routed           | not replayed                     | 95 min, 4.7 GB         | `make pnr UNIT=foe PNR_CORES=4 PNR_TARGETS=grt`         |

dl_frame ran out of its 22 GB cap in detailed routing, dl_demap, dl_err,
dl_ingress, dl_interp, dl_mimo, dl_grad and dl_cpr have not been laid out and
dl_foe has not been routed, so `make pnr` fails (KI-337). The dl_frame row is
timed on placement parasitics after global route, where it also has four
slew violations at each corner. Earlier layouts of dl_csr (RTL 3bee085) and dl_mon
(RTL 335e33a) and the floorplan settings of dl_csr are described in
`syn/README.md` (section 8).

CI runs the targets `lint elab coverage mutants` and aims at half an hour on
an eight-core host and at most 120 minutes on a two-core host. The
clean-clone `.ci/run` of this tree, with an empty HOME and cache, passed in
46.5 minutes of wall time and 324 CPU-minutes (309 user and 16 system,
`time` of the whole run) on the eight-core host with no other job. It chose
five jobs for 23 GB of available memory and one job per core for the
top-level rows, and the lowest available memory of the run was 6.0 GB. An
earlier tree with the same RTL and tests passed in 33.6 minutes and 203
CPU-minutes at four jobs beside one gate-level replay, and the difference
has not been traced.
The half-hour aim is not met. The two-core time has not
been measured. The Verilator builds compile through ccache,
the regression and the mutant rows run longest first, and the top-level
mutant row (M86) builds with every job.
Measured parts of this tree (Verification chapter, CI Run Time): the
instrumented reduced top-level build took 7.7 minutes and 11.2 CPU-minutes
at two jobs with an empty cache, and a cached mutant row of
`unit:cpr` took 137 CPU-seconds against 223 with an empty cache. The
mutant unit rows of the reduced build compile their per-cycle code at `-O0`,
which took one `unit:cpr` build and run from 238 to 154 CPU-seconds, and
`unit:eq` and `unit:frame` from 31 to 26 and from 29 to 22. Among the
instrumented unit rows, `unit_cpr` (317 CPU-seconds) and `unit_cpr_ungated`
(277) cost four to ten times any other unit measured. The ungated rows stay
instrumented because they alone reach the `else` branches of the
`step || CLOCK_GATING` enables. The model replay of `top_rate_limit_foe`
took 171 CPU-seconds against 177 before the last model changes. The whole
`.ci/run` has not been run with these changes, so its total is not
measured.
