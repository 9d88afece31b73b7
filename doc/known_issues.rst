..
   =============================================================================
   known_issues.rst : known issues, missed targets and features not yet built
   =============================================================================

Known Issues
============

Every test expected to fail, every missed target, every mutant that survives
its test and every feature not yet built is listed here with its reason. The
regression lists (``dv/tests.txt``, ``dv/targets.txt``) and the mutant table
(``dv/mutants/mutants.tsv``) refer to these entries by number.

Failing tests and missed targets
--------------------------------

The following table lists the tests that fail and the targets not met.

.. list-table:: Failing tests and missed targets
   :header-rows: 1
   :widths: 8 40 52

   * - ID
     - Item
     - Reason
   * - KI-2
     - ``top_ingress``: the blind IQ gain and phase estimates of X miss the
       front-end imbalance by more than the test's 8 LSB on four of the seeds
       1 to 6.
     - The test runs with a steady carrier phase, so the known symbols, which
       repeat in every superframe, keep a pseudo-covariance that a blind
       estimate cannot tell from an IQ imbalance. After frame lock the
       estimate leaves out the blocks near the superframe header (Ingress,
       section 6.3), which removed the larger part (the X gain error of
       ``+seed=2`` went from 37 to 8 LSB). The 12 pilots of the test's
       superframe cannot be left out at block granularity and keep a residue
       of up to about 8 LSB on these seeds, and the estimate noise of the
       reduced build is about 2 LSB (gain) and 4 LSB (phase) standard
       deviation. With ``+seed`` 1 to 6 the X gain is off by -10, -8, -1, +4,
       +8 and -2 LSB and the X phase by -7, -2, -11, -12, -4 and -1 LSB, so
       seeds 5 and 6 pass. The test reads the estimates about 4,000 blocks
       after the link starts, a little over two time constants of the phase
       loop at its input level (rail RMS about 35 LSB), and the zones hold
       back about a third of the updates after lock. The phase estimate,
       which starts from zero, therefore sits a few LSB below its fixed point
       as well. Seed 4 also fails "AGC settled" at the read, as it did before
       the zones.
   * - KI-4
     - ``top_tracking_red``: the reduced build lost lock at 100 krad/s at
       step shifts 13 and above.
     - The reduced build runs at an eighth of the full symbol rate, so the
       same rotation in rad/s is eight times faster per symbol. The tracking
       target is a property of the full build, and ``top_tracking_red_sym``
       runs the full build's rotation per symbol (12.5 krad/s). At step shift
       10 the test passed on seeds 1 and 2 (BER change -4 % and +5 %), and at
       11 it failed (+14 % and +25 %). It stays listed until it has passed on
       more seeds.
   * - KI-5
     - Tracking target on the full build (``make targets``): the BER rise
       from rest to 100 krad/s exceeds 10 % on seed 1 at N_samp 8, 13, 19,
       21, 22, 23, 27, 30 and 31.
     - At step shift 10 on the current RTL (D = 52), all 75 points ran
       (Verification, Tracking Figures). On seed 1 the rise is +7.8 % to
       +11.2 % over 25 points, 9 of them above 10 %. On seed 2 the rise is
       +4.3 % to +9.1 % over 25 points, none of them above 10 %. On seed 3
       the rise is -2.4 % to +4.4 % over 25 points, none of them above 10 %.
       The points of one seed share their data and noise, so the rise depends
       mostly on the seed, and on seed 1 it lies close to the target at every
       N_samp. The BER at rest is 1.09e-3 to 1.38e-3, within the test's bound
       of 3.86e-3.

   * - KI-27
     - ``top_reset_dp_full``: no superframe is closed with abort by
       ``DP_RESET`` in the full build, so the check "open superframe closed
       with abort" fails.
     - The test premise does not hold in the full build. With 16-symbol pilot
       groups a superframe is six beats long, and the rest of the superframe
       seen open at the sink has left dl_demap before ``DP_RESET`` reaches
       the datapath. The beats equal the bit-true model, and
       ``top_reset_dp_full_p64`` (64-symbol groups) passes.
   * - KI-40
     - Penalty target for 64QAM (``penalty_64qam``): the bit-true model needs
       17.35 dB for BER 1e-3, 1.31 dB more than the floating-point model
       (16.05 dB), where the limit is 0.5 dB. ``top_qam64`` and
       ``top_qam64_full`` are listed against the same cause.
     - Both models program the CMA radius of the sent superframe (1246 for
       the test superframe, Equalizer section 3) instead of that of the grid
       alone (928). The bit-true BER falls from about 0.16 to 3.09e-3 at
       15.5 dB and 9.15e-4 at 17.5 dB.
       The floating-point chain reaches 1.64e-3 and 2.73e-4 there. The
       stage attribution of the penalty flow is built for QPSK only, so the
       stage that takes the remaining 1.3 dB is not yet known. 16QAM meets
       the target with its stream radius of 977 (0.21 dB). In the reduced
       build ``top_qam64`` passes through every acquisition state to
       tracking and matches the bit-true model on every beat, but its BER is
       0.219 at 14.8 dB against the bound of 3.92e-3. It never left ACQ_AGC
       until the settle filter of the AGC was made to span the same number
       of symbols in every build (Ingress, section 8.3, design review row
       R4-6). In the full build ``top_qam64_full`` also reaches tracking and
       matches the model, with a BER of 9.03e-3 at 14.8 dB against its bound
       of 3.92e-3 (AWGN curve at 13.3 dB), in line with the penalty. Why the
       reduced build, with its 8 taps, does so much worse is not analysed.
   * - KI-42
     - ``top_fmt_switch``: QPSK to 64QAM under traffic with Y 16 symbols
       behind X. After the change 26 cycle slips are counted, CYCLE_SLIP is
       set, and 4,595 of 17,280 bits are decided wrongly at 26 dB.
     - The per-lane format select of design review row R2-5 (Superframe
       Handling, Format Changes at the Superframe Start) is built in
       dl_frame, dl_cpr and dl_err, and every beat and snapshot of the run
       equals the bit-true model, which follows the same rule. The errors
       therefore come from the signal path after the change. The
       transmitter sends every format at unit mean power, and the equalizer
       gain converged on QPSK with its CMA radius of 512 puts the 64QAM
       stream at about 0.74 of the amplitude of the 64QAM grid (mean power
       32,768 against 60,040), and the errors last through the eight
       superframes that the test receives after the change. This cause is
       inferred from these figures and was not traced in a run. The
       specification does not yet say how the equalizer
       gain follows a format change in tracking (for example a gain step by
       the ratio of the stream radii at the target block, or a return to
       CMA with the new radius).

Features not yet built
----------------------

The following table lists the features of later releases and the parts of
this release that are not yet built.

.. list-table:: Features not yet built
   :header-rows: 1
   :widths: 8 40 52

   * - ID
     - Feature
     - State
   * - KI-11
     - Cycle-slip correction of QAM decisions
     - dl_frame finds and corrects cycle slips at the pilots, and the
       directed cases of ``unit_frame`` pass, among them pilots turned
       inside and outside the cone of the next quadrant. The top-level
       test ``top_cycle_slip`` forces a quarter turn in the channel between
       two pilots and passes, with one slip counted in each polarization.
       The other top-level rows show that no false slip is taken. The decision
       rotation follows the QPSK level rule, so ``dec`` of a corrected 16QAM
       or 64QAM symbol is wrong while ``r`` is right. While the blind phase
       search is selected the Viterbi-Viterbi branch keeps running without
       operand isolation.
   * - KI-13
     - Singularity guard
     - ``stat.sing_event`` is tied low.
   * - KI-14
     - 2.0 to 2.5 samples per symbol, and reconfiguration in traffic, at the
       top level
     - The sample-domain hardware covers the range and is unit-tested. Top-level
       runs use exactly two samples per symbol.

Other limitations
-----------------

The following table lists weaknesses found by tests, probes and review that
are not yet fixed.

.. list-table:: Other limitations
   :header-rows: 1
   :widths: 8 40 52

   * - ID
     - Limitation
     - Reason or state
   * - KI-20
     - CI runs the shorter proofs only.
     - ``formal_interp_plain`` (34 minutes) and ``formal_interp_bmc`` (59
       minutes) pass, but run in ``make formal`` only because of their run
       time.
   * - KI-21
     - Synthesis and timing are not closed at 360 MHz. Of the RTL of this
       release, dl_csr, dl_mon, dl_frame, dl_interp and dl_foe are
       synthesized and timed in the reduced build without a failing
       endpoint. The full-size dl_frame failed by 4,346 ps in its pilot slip
       decisions, which have since been restructured. Timed on its own with
       every input charged 555 ps, the restructured dl_frame_slip still fails
       by 209 ps (best figure), and the full dl_frame has not been
       synthesized again. dl_ingress, dl_ted, dl_mimo, dl_err, dl_grad,
       dl_cpr, dl_demap, the slice and the bottom-up timing of dl_top
       (``make synth-top``) have no figures on this RTL, so the paths between
       units are not timed. The first dl_cpr run stopped on a Yosys
       assertion in memory mapping (fixed in the RTL), and the second was
       still in technology mapping at its limit of 50 minutes. Only dl_csr
       has been laid out, and its detailed
       routing did not finish in three runs, so there is no DRC count. One
       layout attempt of the whole reduced dl_top was stopped in synthesis.
     - The units shared one synthesis slot with other runs on a host loaded
       above 15 on eight cores, where one reduced unit took up to 17 minutes
       and the full dl_frame 34 minutes, and the whole-block runs were made
       twice without reaching every unit. The reduced dl_top holds about 2.2
       million cells, far more than the build host routes in a few hours.
       The figures that exist are in the Implementation chapter and the
       README.
   * - KI-22
     - Registers with a reset that share a block with control state, the
       narrow loop, NCO and state machine registers, and the dl_interp
       gearbox state run on the free clock. The gate cell is placed at size
       x1 only, and its test enable is tied to 0.
     - The wide step-loaded and rarely loaded banks of every unit are gated
       and listed in each unit's section (Clock gating). The platform lists
       its clock-gate cells among the cells not to use in mapping, so the
       wrapper places ICGx1_ASAP7_75t_R by name, and its drive of a large
       bank has not been checked in layout. The proofs read the design
       without gates because they step every register on one clock.
   * - KI-23
     - The elastic buffer, the pilot banks and the dl_foe and dl_cpr delay
       lines are flops, not RAM macros.
     - Each step writes up to ``LANES+2`` samples at any offset (elastic
       buffer), and dl_foe reads both pilot banks in parallel. The dl_foe and
       dl_cpr delay lines are a few steps deep and align pipeline stages, so
       they are register chains. The RAM wrapper places macros for every
       array of its own over 4,096 bits.
   * - KI-24
     - With the sample clock slow at two samples per symbol, the elastic
       buffer fill, and with it the latency in cycles, grows by one block per
       extra block of interpolants until an input gap drains it.
     - The latency stays fixed in blocks, as the architecture states.
   * - KI-25
     - ``make elab`` elaborates the reduced build only.
     - The full build needs over 12 GB and more than 20 minutes in Yosys.
       ``make elab-full`` runs it.
   * - KI-30
     - DC offsets that differ between lanes (a time-interleaved ADC) are not
       removed.
     - The DC estimate is common to the lanes of a polarization (design
       review row R3-1), because per-lane estimates took in the known symbols
       that return to the same lanes in every superframe.
   * - KI-32
     - After a format commit in tracking dl_mon takes the new format a few
       blocks after dl_err, so dl_err briefly forms the CMA error on the new
       grid.
     - Both follow the commit rule of their own stage. The QPSK-to-64QAM
       change under traffic is ``top_fmt_switch`` (KI-42).
   * - KI-34
     - Seven of the 42 bins of the functional coverage are empty.
     - They are listed with their reasons in ``dv/coverage/holes.txt``. Six
       are settings that only the full build or a step shift above 13 reach,
       and the 64QAM format bin stays empty because the 64QAM rows stop on
       their known failures (KI-40, KI-42). The
       settings bins that the tests set through ``DP_RESET`` are hit since
       the cover points also sample when the datapath leaves reset.