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
     - ``top_ingress``: the blind IQ gain and phase estimates miss the
       front-end imbalance by more than the test's 8 LSB.
     - The DC and IQ estimates are common to the lanes of a polarization, so
       the lane balance points no longer apply. The test runs with a steady
       carrier phase, and the header and pilots repeat in every superframe,
       so the received samples keep a pseudo-covariance of a few percent of
       the signal power that a blind estimate cannot tell from an IQ
       imbalance. With ``+seed`` 1 to 6 the X gain estimate settles 2 to 37
       LSB from the imbalance and stays there. A carrier frequency offset or
       laser linewidth turns the residue around so that it averages out.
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
     - Tracking target on the full build (``make targets``): every tracking
       point fails the test's check of the BER at rest against the AWGN bound
       of 3.9e-3 (KI-7), and not every point has been run.
     - At step shift 10 the BER change from rest to 100 krad/s is within the
       target at all 40 points run (every N_samp from 8 to 32 on seed 1,
       N_samp 8 to 18 and 32 on seed 2, and N_samp 8, 16 and 32 on seed 3),
       from -5.8 % to +7.2 %. The BER at rest is 3.9e-3 to 5.7e-3. These runs
       used the full build with D = 56, before LAT_FOE was shortened to 4.

   * - KI-6
     - Mutant M29 survives its unit testbench.
     - It changes logic that only the full build reaches (a third pilot in
       one block), and the dl_foe unit testbench runs the reduced build.
       Eleven rows are proved equivalent by eqy (``dv/mutants/eqy``), and the
       other 40 of the 52 rows are killed (``make mutants``). The seven
       cycle-slip rows M61 to M67 added after that run are killed by
       ``unit_frame`` (``scripts/run_mutants.py`` with ``--only``).
   * - KI-7
     - The full build loses more than the reduced build against the AWGN
       curve at rest.
     - Before the gradient was normalized to one position, the full-build
       update gain per block was eight times that of the reduced build at the
       same step shift. At step shift 10 the taps swung with a period of four
       update delays, and at 12 they settled short of the least-squares taps
       (0.7 dB). At step shift 10 with D = 56 the BER at rest is 3.9e-3 to
       5.7e-3 (KI-5). The loss ahead of the equalizer was the per-lane DC
       removal (1.15 dB, design review row R3-1), which is replaced. ``make
       penalty`` now finds at most 0.01 dB per fixed-point stage at step shift
       13, but the tracking runs at step shift 10 have not been repeated on
       the final RTL, so the rest BER of the tracking test is not yet
       explained.
   * - KI-27
     - ``top_reset_dp_full``: no superframe is closed with abort by
       ``DP_RESET`` in the full build, so the check "open superframe closed
       with abort" fails.
     - The test premise does not hold in the full build. With 16-symbol pilot
       groups a superframe is six beats long, and the rest of the superframe
       seen open at the sink has left dl_demap before ``DP_RESET`` reaches
       the datapath. The beats equal the bit-true model, and
       ``top_reset_dp_full_p64`` (64-symbol groups) passes.
   * - KI-28
     - ``top_throughput_full``: the BER over the throughput window is
       4.1e-3, above the bound of 3.9e-3.
     - The full-build loss at rest of KI-7. The throughput checks themselves
       pass (32 symbols per clock, no slip, drop or abort).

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
   * - KI-10
     - RDE and DD-LMS at the top level
     - dl_err computes CMA, RDE and DD-LMS errors and dl_mon selects them per
       format and state (``unit_err``, ``unit_mon``). The ACQ_RDE and
       ACQ_FOE_DA lock tests are dwell-only, because no convergence metric
       and no data-aided frequency detector are built.
   * - KI-11
     - Cycle-slip correction at the top level and for QAM decisions
     - dl_frame finds and corrects cycle slips at the pilots, and the
       directed cases of ``unit_frame`` pass, among them pilots turned
       inside and outside the cone of the next quadrant. No top-level test
       injects a slip, because the testbench channel has no slip model, so
       the top-level rows show only that no false slip is taken. The
       bit-true model does not yet follow the correction. The decision
       rotation follows the QPSK level rule, so ``dec`` of a corrected 16QAM
       or 64QAM symbol is wrong while ``r`` is right. While the blind phase
       search is selected the Viterbi-Viterbi branch keeps running without
       operand isolation.
   * - KI-12
     - 16QAM and 64QAM (data-aided FOE, per-lane format select)
     - The soft demapper handles all three formats, with the format taken per
       block. The per-lane format rule of row R2-5 of the design review is in
       the frame specification.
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
     - Synthesis and timing are not closed at 360 MHz. Only dl_csr has been
       laid out, and its detailed routing did not finish. dl_top has not been
       synthesized whole, so the paths between units are not timed.
     - The reduced dl_top holds about 2.2 million cells, far more than the
       build host routes in a few hours. The figures that exist are in
       the Implementation chapter and the README.
   * - KI-22
     - Register banks use plain step enables, and the clock-gate wrapper is
       not instantiated.
     - Clock gating of the step-enabled banks is left to a later pass.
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
       change under traffic is not yet a test.
   * - KI-33
     - The full-build tracking, latency, throughput and model-match runs of
       ``make targets`` and ``unit_eq_full`` were taken before the last
       merge (D = 56 instead of 52 in the full build) and have not been
       repeated.
     - The full build compiles in about ten minutes and each tracking point
       runs for about three, so they did not fit after the merge.
   * - KI-34
     - The settings cover points sample the configuration only when a commit
       lands, so settings that the tests apply through ``DP_RESET`` are not
       counted, and four settings bins and the frame-loss bin are empty.
     - The holes are listed with their reasons in ``dv/coverage/holes.txt``.
       The cover points should also sample when the datapath leaves reset,
       and a test should lose frame lock through missed headers.
