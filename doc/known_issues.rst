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
     - Each lane settles where its own samples balance. With a 256-symbol
       superframe the known symbols fall on the same lanes every superframe,
       so the lane balance points spread from -61 to -2 LSB. The test compares
       with the common imbalance instead of the lane balance point.
   * - KI-3
     - ``top_foe``: with a carrier offset of 0.01 of the symbol rate the
       frequency estimate settles low and the BER is far above the curve.
     - The detector bias and the integrator dead zone are fixed. The
       estimate now averages 642 against 655 over nine seeds, but a single
       read spreads by about 100, outside the test's window of 49, on six of
       nine seeds. Two seeds still show cycle slips during acquisition.
   * - KI-4
     - ``top_tracking_red``: the reduced build loses lock at 100 krad/s.
     - The reduced build runs at an eighth of the full symbol rate, so the
       same rotation in rad/s is eight times faster per symbol. The tracking
       target is a property of the full build. At step shift 13 (seed 1) the
       BER rises from 1.7e-3 at rest to 6.9e-2. ``top_tracking_red_sym`` runs
       the full build's rotation per symbol (12.5 krad/s) and passes.
   * - KI-5
     - Tracking target on the full build (``make targets``): the BER at rest
       is about 2.3 dB above the AWGN curve, and the rise at 100 krad/s is
       8.2 % at N_samp 8, 10.8 % at 16 and 10.4 % at 32 on seed 1 (target
       10 %).
     - The rest penalty is not yet attributed to a unit. The equalizer step
       shift that keeps the loop stable with D = 64 (13) leaves a lag of
       about 0.02 rad at 100 krad/s.
   * - KI-6
     - Mutants M28 and M29 survive their unit testbenches.
     - Both change logic that only the full build reaches (the block total
       over four vote groups, a third pilot in one block), and the unit
       testbenches run the reduced build. Twelve rows are proved equivalent
       by eqy (``dv/mutants/eqy``), and the other 38 of the 52 rows are
       killed (``make mutants``).
   * - KI-7
     - The full build loses more than the reduced build against the AWGN
       curve at rest.
     - Before the gradient was normalized to one position, the full-build
       update gain per block was eight times that of the reduced build at the
       same step shift. At step shift 10 the taps swung with a period of four
       update delays, and at 12 they settled short of the least-squares taps
       (0.7 dB). The loss at rest has not been measured again at step shift
       13 with the shorter update delay. About 0.8 dB is lost ahead of the
       equalizer and is not yet attributed. The dl_cpr window sensitivity is
       larger than a fourth-power estimate predicts.
   * - KI-8
     - ``top_reset_rst``, ``top_reset_dp`` and ``top_dr7`` fail on stimulus
       seed 1 at step shift 13 with the update delay of 60 blocks.
       ``top_reset_rst`` locks on an output that matches no transmitted
       superframe (BER 0.50), ``top_reset_dp`` measures a BER of 3.0e-2 and
       ``top_dr7`` 4.2e-3, against the bound of 3.9e-3.
     - The equalizer reacquires on a different path after the delay change.
       On seeds 2 to 6 all three tests pass. At the old delay and gain the
       same tests pass on seed 1 but put out a superframe that matches no
       transmitted one on seed 3 (all three) and seed 4 (``top_reset_rst``).
       The BER windows after reacquisition
       are short (7,200 and 4,320 bits), and the singularity guard (KI-13) is
       not built, so one poor acquisition decides the test.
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
     - RDE and DD-LMS error modes
     - dl_err computes the CMA error in every mode. DD-LMS needs a decision
       level in the register map.
   * - KI-11
     - Blind phase search, cycle-slip detection and correction
     - The dl_cpr and dl_frame latencies already hold their depth, so adding
       them will not change D or the latency.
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
     - Coverage is not measured and CI does not yet run coverage and every
       proof.
     - ``make formal`` runs the bounded gearbox proofs outside CI because they
       take several minutes each.
   * - KI-21
     - Synthesis and timing are not closed at 360 MHz, and no layout was run.
     - See the README for the figures that exist.
   * - KI-22
     - Register banks use plain step enables, and the clock-gate wrapper is
       not instantiated.
     - Clock gating of the step-enabled banks is left to a later pass.
   * - KI-23
     - The elastic buffer, the pilot banks, the dl_foe and dl_cpr delay lines
       and the full-build delay lines of dl_frame are flops, not RAM macros.
     - Each step writes up to ``LANES+2`` samples at any offset (elastic
       buffer), and dl_foe reads both pilot banks in parallel. The RAM wrapper
       maps nothing to macros yet.
   * - KI-24
     - With the sample clock slow at two samples per symbol, the elastic
       buffer fill, and with it the latency in cycles, grows by one block per
       extra block of interpolants until an input gap drains it.
     - The latency stays fixed in blocks, as the architecture states.
   * - KI-25
     - ``make elab`` elaborates the reduced build only.
     - The full build needs over 12 GB and more than 20 minutes in Yosys.
       ``make elab-full`` runs it.
