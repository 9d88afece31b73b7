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
     - ``top_qam64_full``: BER 4.24e-3 (715 errors in 168,480 bits) at 14.8 dB
       against its bound of 3.92e-3, run on the RTL before the DC estimate
       left out the header zones. Tracking is reached, and every beat and
       every LLR sign equals the bit-true model.
     - The test runs a steady carrier phase, so the DC estimate held the mean
       of the known symbols (KI-50). On the test's input the bit-true model
       gives 4.40e-3 over the same superframes, 4.42e-3 with ``DC_SHIFT`` 14
       committed in tracking, 3.46e-3 with ``DC_EN`` at 0, and 3.67e-3 with
       the DC update held in the header zones of Ingress, section 6.3, as
       the design now does. The row has not been run on that RTL. The bound
       leaves 64QAM little implementation margin (KI-60). The 64QAM penalty
       target passes (``make penalty-target-64qam``, 2\ :sup:`21` bits:
       bit-true model 16.28 dB, floating-point model 16.11 dB, 0.17 dB
       against the limit of 0.5 dB) with the zone-held DC estimate and the
       start-up settings of the Monitor specification. ``top_qam64`` passes
       in the reduced build with 3.919e-3 on the earlier RTL.
   * - KI-45
     - Penalty target for 16QAM (``penalty_16qam``, ``make
       penalty-target-16qam``): after the reference-power change the link
       reached ACQ_TRACK only at block 9,938, after two ACQ_FOE_DA
       timeouts, so 920,160 bits were counted where the target needs
       1,048,576.
     - A single header left the coarse estimate of Carrier Recovery,
       section 2.11 a residual of 19 to 49 units of 2\ :sup:`-16` turn per
       symbol at 10.5 dB, and the pilot loop with ``kp`` 12 pulls in only
       from about 15 units (with the load forced to 0, 8, 12 and 15 it
       locked, with 18 and 25 it did not). The estimate now sums
       2\ :sup:`HDR_AVG` headers, with HDR_AVG 4 of the start-up settings on
       this 256-symbol superframe, and the restart clears the loop. The
       first load is 3 units, the link tracks at block 2,489 on its first
       attempt, and the target passes: bit-true model 11.03 dB,
       floating-point model 10.94 dB (0.09 dB, with the DC estimate that
       leaves out the header zones).
   * - KI-50
     - ``top_fmt_agc_l96``: after QPSK to 64QAM at 24 dB with L = 96 the
       64QAM BER is 6.8e-3 against the AWGN bound of 3e-13. Lock, AGC gain,
       SIG_X, QPSK and 16QAM meet their checks, and every beat equals the
       bit-true model.
     - The test's carrier phase is steady, so the mean of the known symbols,
       which repeat in every superframe, does not average out. The DC
       estimate (Ingress, section 5) settles on that mean at any leak and
       subtracts it from every sample, which leaves a mean error of about
       10 LSB per rail at the dl_cpr output against a half level step of
       28 LSB. On a 64QAM link from reset with the same superframe at 24 dB
       the bit-true model gives 8.65e-3, 8.47e-3 with ``DC_SHIFT`` 14
       committed in tracking as the start-up settings give, and 6.26e-3 with
       ``DC_SHIFT`` 14 at a carrier offset of 1/96 of the symbol rate, where
       the mean is steady as well. With ``DC_EN`` at 0, or with an offset of
       0.01 of the symbol rate, no bit of about 260,000 is wrong. In a model
       changed to hold the DC update in the header zones of section 6.3, as
       the IQ update is held, no bit is wrong in the last 500 of 1,012
       superframes. The estimate taken before the first lock decays with the
       longer time constant of the zones, so errors remain for about 500
       superframes after tracking, most of them in the first 170. Until the
       testbench noise followed the format on the line, the 64QAM part of the
       row ran 4.8 dB below the Eb/N0 of the run (9.7e-3), and
       ``top_fmt_agc_l1024`` failed on that alone. It now passes.
   * - KI-51
     - ``top_fmt_offset_m16`` and ``top_fmt_offset_0``: after QPSK to 64QAM
       at 26 dB, 1 bit of 12,960 is wrong at W = 8 and none at W = 64, with
       the DC estimate held in the header zones. Lock is held, no slip is
       counted, and every beat equals the bit-true model.
       ``top_fmt_offset_m1``, ``top_fmt_offset_p1`` and
       ``top_fmt_offset_p16`` pass. Before the zone-held DC estimate the
       rows at -16, +1 and +16 had 4, 1 and 1 errors and the rows at 0 and -1
       none, so the single errors move with the stimulus.
     - The carrier phase is steady, so the DC estimate holds the mean of the
       known symbols (KI-50), which leaves a mean error of about 3 LSB per
       rail on X and 6 to 7 LSB on Y at the dl_cpr output with L = 256. In
       the second and third superframe after the change, at both windows,
       the rms error at the dl_cpr output rises from 7 to 8 LSB to 10 to
       11.5 LSB. The error mode changes there from CMA to DD-LMS, but the
       cause of the rise is not traced further. With the bias and the phase
       noise of the 8-symbol window this leaves little margin to the half
       level step of 28 LSB. On the test's inputs the
       model has no error with ``DC_EN`` at 0 from tracking on, and one
       (``-16``) with the DC update held in the header zones. Until the
       testbench noise followed the format on the line, the 64QAM part ran
       4.8 dB below the Eb/N0 of the run, with 1 to 8 errors in every row.
   * - KI-60
     - ``top_acq_64qam``: 64QAM acquisition at 2.5 samples per symbol with
       0.0543 of the symbol rate reaches the first beat, and every beat
       equals the bit-true model, but the BER counted from the first beat
       over eight superframes is 4.69e-3 against the bound of 3.92e-3, with
       the header averaging and the zone-held DC estimate.
       ``top_acq_irq_64qam`` (-0.0543) passes with 3.88e-3. Before those
       changes the two rows gave 5.3e-3 and 6.7e-3. The test applies the
       start-up settings in full, ``DC_SHIFT`` 14 committed once TRACK is
       set included.
     - DD-LMS starts with the output in ACQ_TRACK, so the first two
       superframes at +0.0543 carry 22 and 15 errors of 2,160 and the next
       six 52 to 54 of 12,960 (4.0e-3 to 4.2e-3, without and with the
       ``DC_SHIFT`` step). Settled from the tenth superframe, the same
       link gives 3.49e-3 (``top_freq_250_64qam_pos``) and ``top_qam64``
       3.919e-3. The bound is the AWGN curve at Eb/N0 less 1.5 dB, while the
       64QAM floating-point chain alone is 1.34 dB (penalty target) to 1.47 dB
       (KI-82) from that curve and the bit-true model may add 0.5 dB, so a
       64QAM row at 14.8 dB meets the bound by chance. The carrier offset
       turns the mean of the known symbols, so the DC estimate is not the
       cause: at +0.0543 the row counts 91 errors with ``DC_SHIFT`` 14
       committed in tracking, against 89 without that step, and the model
       counts 94 on the same input with ``DC_EN`` at 0. A model with DD-LMS from ACQ_FOE_DA on had 10 and 13
       errors in the first two superframes at +0.0543 but did not reach
       tracking at -0.0543 within the run. The full-build acquisition rows of 64QAM
       meet the bound at both signs of the offset (KI-58).
   * - KI-63
     - ``top_rate_latency_250``: the first mode meets the latency bound at
       2.0 and 2.5 samples per symbol, but after the second change of rate in
       the same run the receiver does not reach tracking, or the sink
       measures a constant offset of hundreds of cycles.
     - The fiber model of the testbench moved its channel time back at every
       change of rate (KI-131), so after the datapath reset of each phase the
       receiver saw noise alone for about as long as the previous phase had
       lasted, 1,734 to 19,712 cycles in the full-build row. Acquiring on
       that noise, the frequency loop moved to about -2,800 units of
       2\ :sup:`-16` turn per symbol with no offset on the link, the loop
       kept it over the restart (KI-62), and QPSK reached ACQ_TRACK with about
       half its bits wrong, which the sink aligned to an unrelated
       superframe (KI-130). The offset was therefore always a whole number
       of superframes. The bit-true model run on the recorded input shows the
       same. The fiber now keeps its time across a change of rate, and
       ``top_rate_latency_250`` passes with no restart and no bit error in
       any phase, at 125 to 126 cycles at 2.0 and 149 to 151 at 2.5 samples
       per symbol. The full-build row has not been run with the change.
   * - KI-70
     - ``top_reconf_frame`` and ``top_dr14``: at a change of the superframe
       length committed in tracking the beats differed from the bit-true
       model at the target block.
     - dl_frame took the target block as a valid superframe start and left
       TRACK one block later, where the specification (Superframe Handling,
       Lock Controller) sends the controller to SEARCH at the target block.
       dl_frame now evaluates the target block with the committed settings,
       and both rows pass with every beat equal to the model. The rows
       ``top_dr14_p77`` and ``top_dr14_p102`` of ``make targets``, which
       failed the same way, have not been run again.
   * - KI-71
     - ``top_ingress_link``: with 200 kHz linewidth (scaled per symbol) and
       an offset of 0.002 of the symbol rate, the blind IQ estimates of X
       miss the imbalance by more than 8 LSB on seeds 1, 3 and 6.
     - Over seeds 1 to 6 the X gain is off by -8.3, +1.7, -9.3, -2.3, -3.3
       and -1.3 LSB and the X phase by -4.1, -6.1, -10.1, -5.1, -7.1 and
       -9.1 LSB. The moving phase removes most of the pseudo-covariance of
       the repeated known symbols that KI-2 names, but the phase estimate
       stays below its value on every seed, which points at the phase loop
       not having settled when the test reads it. Not traced. AGC, timing
       lock, BER and slips pass on every seed.
   * - KI-110
     - ``penalty_64qam`` (``make penalty-target-64qam``) passed at 0.49 dB,
       just inside the limit of 0.5 dB, and the figure moved with the block
       at which the link entered ACQ_TRACK. It was 0.39 dB before the coarse
       frequency estimate summed 16 headers.
     - The link has no front-end DC, so the DC estimate of dl_ingress held
       only the mean of the repeated header and pilot symbols, which the
       reset ``DC_SHIFT`` follows during acquisition. ``DC_SHIFT`` 14,
       committed on the entry into ACQ_TRACK by the start-up sequence, then
       held that value for the whole count. At 17.5 dB the 16 headers moved
       the entry from block 2,272 to 2,588 and the estimate there from
       -0.43 to -0.63 input LSB on the X in-phase rail (-0.06 to -0.23 on
       the Y in-phase rail), and the bit errors from 893 to 1,048 of
       2,093,040. A run of the bit-true model by hand with ``DC_EN`` 0 on
       the same input had 722 errors, and the floating-point chain 634. The
       DC estimate now leaves out the blocks of the header zones (Ingress,
       section 5), and the target passes at 0.17 dB (bit-true model
       16.28 dB, floating-point model 16.11 dB), with 762 errors at
       17.5 dB.
   * - KI-200
     - ``make gate-units`` fails on the synthesis netlists of dl_frame and
       dl_demap with ``top_smoke``. ``out.r`` and ``out.dec`` of dl_frame
       are unknown on the first cycle after reset and on 141 cycles up to
       cycle 160 of the recording, and the stream data, keep, last and user
       signals of dl_demap on the cycles from 7 to 2,090.
     - Every unknown cycle has the valid flag of the output low in both the
       netlist and the RTL, every other output is known after reset, and
       every known bit matches the RTL on every compared cycle. The output
       data registers are datapath registers without reset, which hold
       unknown values until the first live data reaches them. The check
       requires every output to be known after reset and cannot tell a data
       output qualified by a valid flag from a control output. dl_err also
       fails, with ``err.e`` unknown after reset, and its mismatches have not
       been checked in this way.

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
   * - KI-14
     - Samples per symbol changed by a commit in traffic, and the full-build
       rate and frequency rows
     - Top-level rows run 2.0, 2.25, 2.37 and 2.5 samples per symbol with the
       sample clock 100 ppm off and front-end gaps, in QPSK, 16QAM and 64QAM,
       on the reduced build, and ``top_reconf_ingress`` commits the rate in
       tracking. The full-build rate and frequency rows of ``make targets``
       have not been run, except the acquisition rows (KI-58).
   * - KI-56
     - Reset values of the acquisition timeouts
     - The reset values of ACQ_TIME give ACQ_RDE and ACQ_FOE_DA a timeout of
       zero, so a lock test that never passes holds the machine in that
       state, and their dwells exceed the acquisition budget of the full
       build. The Monitor specification gives a start-up sequence with a
       timeout in every state that meets the budget, and the acquisition
       tests apply it.
   * - KI-58
     - Acquisition target for 16QAM on the full build at -0.0543 of the
       symbol rate
     - With the start-up settings and 2.5 samples per symbol, QPSK reaches
       frame lock at 69,168 symbols and the first beat at 72,496 (52,580 and
       56,112 at -0.0543). At +0.0543, 16QAM and 64QAM reach frame lock at
       77,001 symbols and the first beat at 113,454 and 95,022, with a BER of
       2.21e-3 and 3.29e-3 within their bounds, and 64QAM at -0.0543 reaches
       them at 60,874 and 68,400 with a BER of 3.11e-3. 16QAM at -0.0543
       reaches the same two figures, but the BER counted from the first beat
       is 3.33e-2 against 4.39e-3, because the first superframe after lock
       has 3,923 of its 15,624 bits wrong and the next seven only 29 to 40
       (KI-59). Every beat of these runs equals the bit-true model
       (``top_acq_full_*`` and ``top_acq_irq_full_*`` of ``make targets``).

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
   * - KI-100
     - The 16QAM and 64QAM acquisition of the full build at the default
       frame is budgeted for one attempt, but with HDR_AVG 3 of the start-up
       settings an attempt can end in the ACQ_FOE_DA timeout.
     - Eight headers leave the coarse estimate a spread of about 8 units of
       2\ :sup:`-16` turn per symbol at the 16QAM target SNR (Carrier
       recovery, section 2.12, by calculation), at the edge of what the
       pilot loop holds with ``kp`` 12. ``top_acq_16qam`` (reduced build,
       8 headers) loads 3,573 and 3,563 against a settled 3,551, does not
       pull in on its first attempt and tracks after one restart. Sixteen
       headers, as the penalty links use, do not fit the budget at
       ``L`` = 2,048. The full-build acquisition rows have not been run
       (KI-58).
   * - KI-20
     - CI runs the shorter proofs only.
     - ``formal_interp_plain`` (34 minutes) and ``formal_interp_bmc`` (59
       minutes) pass, but run in ``make formal`` only because of their run
       time.
   * - KI-21
     - Synthesis and timing are not closed at 360 MHz. In the reduced build
       dl_csr, dl_mon, dl_ted, dl_frame, dl_demap, dl_err and dl_ingress
       meet 360 MHz before placement on the RTL of this release. dl_interp
       and dl_foe have figures without a failing endpoint on earlier RTL only,
       and so have dl_mimo (+1,011 ps) and dl_grad (+763 ps), whose netlists
       predate dl_grad_corr and the three configuration bits of the header
       averaging. dl_cpr has no figure. Built bottom up, its part dl_cpr_bps
       stopped twice in ABC of its window sums, at the 50-minute limit with
       the speed script and at the 12 GB limit with the area script. So
       ``make synth-top`` has not run on one RTL, the paths between units
       are not timed, and the whole dl_top netlist has not been simulated.
       The synthesis netlists of dl_csr, dl_mon and dl_ted replay
       ``top_smoke`` exactly from X, and dl_frame and dl_demap do so
       wherever their outputs are known (KI-200). At full size the slip decisions fail by
       209 ps with every input charged 555 ps and pass by 234 ps when
       re-timed with the 112 ps of the flops that drive them, but the whole
       dl_frame has not been synthesized again. The dl_cpr unwrap, the
       gradient tree and the demap packing pass at full size. The blind
       phase search minimum search stopped at its limit in coarse synthesis,
       and its window sums, the frame search, the gearbox and the slices were
       not run. dl_csr was laid out to global route with no setup, hold, slew
       or capacitance violation at WC and BC, and its detailed route was
       stopped at 30 % of the first iteration with 1,487 open violations.
       dl_mon and the slices have not been laid out.
     - Synthesis and layout run one at a time on the build host, and the
       re-runs of this release held the lock throughout. The window sums of
       dl_cpr_bps form one module of 477,514 generic gates for 256 channels,
       which ABC did not map within 50 minutes or 12 GB. dl_mimo and dl_grad
       take 30 and 47 minutes. The figures and their make targets are in the
       Implementation chapter and ``syn/README.md``.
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
     - Part of the functional coverage stays empty in ``make test``, and
       every empty bin is listed with its reason in
       ``dv/coverage/holes.txt``.
     - The cover points now include the rate and carrier offset of the
       stimulus, the acquisition states entered and the restarts from each
       state, N_samp crossed with the tap count, the shadowed registers
       committed in tracking, the format crossed with the error mode and the
       estimator per format, the sticky bits, the interrupt and counter
       saturation. The empty bins are settings of the full build (taps above
       8, N_samp above 4, hit by the ``top_prune_full_*`` rows of
       ``make targets``), stimuli and timeouts that no row drives (a negative
       offset up to half the range or beyond it, a timeout in ACQ_AGC,
       ACQ_TIMING, ACQ_CMA or ACQ_RDE, a saturated counter). In ``make
       coverage`` on the merged tree 115 of the 141 bins were hit. A failing
       run writes no coverage data, so the rows listed as failing add
       nothing until they pass.
   * - KI-46
     - A ``CPR.BPS`` change committed within 96 symbols of a format change or
       of another ``CPR.BPS`` change gives wrong search window sums near
       both.
     - dl_cpr cuts the search windows at the one segment start in their
       reach (Carrier Recovery, section 3.1), and the checker properties
       ``a_one_start_x`` and ``a_one_start_y`` fire when two lie there.
       Format changes at superframe starts are at least 96 symbols apart. No
       test commits ``CPR.BPS`` that close.
   * - KI-57
     - Input-to-LLR latency above 2.0 samples per symbol
     - The latency is fixed in sample steps up to the elastic buffer and in
       symbol steps after it, but not in cycles (Interpolator, section 9.1).
       In the reduced build ``top_rate_latency_250_16qam`` measured 124 to
       126 cycles at 2.0 and 149 to 151 at 2.5 samples per symbol, within the
       stated bound. The full-build rows have not been run.
   * - KI-59
     - First superframes after lock in 16QAM and 64QAM with a carrier offset
     - The rotator anchor of the first superframe after lock can come from a
       header that dl_cpr decided before the data-aided frequency load. Later
       headers re-vote the quarter turn with the final correction tags, and
       two agreeing votes re-anchor at the following superframe start, so the
       symbols up to that start can be turned wrong. dl_demap releases 16QAM
       and 64QAM only in ACQ_TRACK, after the load.
   * - KI-62
     - A QPSK carrier offset beyond the range of 1/16 turn per symbol (0.0651
       of the symbol rate, 600 MHz at 2.5 samples per symbol) sets
       FOE_CLAMP only in the acquisition attempts in which the loop reaches
       its clip.
     - The fourth-power detector cannot tell such an offset from its alias
       0.0651 - 1/8 = -0.0599, which lies inside the range, so the loop
       usually locks to the alias without reaching the clip and the attempt
       ends in the ACQ_FRAME timeout (Carrier Recovery, section 2.13). The
       loop is clipped at the detector range and cleared in every step
       without ``foe_run``, so each attempt starts from zero, and an attempt
       whose loop reaches the clip sets FOE_CLAMP and can track the residual.
       ``top_rate_limit_foe`` checks exactly this and passes (22 restarts in
       its run). Whether tracking at the clip should be prevented is not
       decided. For 16QAM and 64QAM the header load clips and sets
       FOE_CLAMP (``top_rate_limit_foe_16qam`` and unit run
       ``da_16qam_range``).
   * - KI-65
     - The singularity rebuild path of dl_grad is timed in the reduced build
       only.
     - The mirror is formed in one step, from the accumulators through the
       tap rounding, a select over ``MAX_TAPS`` positions and a saturating
       negation into the accumulators. ``make synth-grad SYN_BUILD=reduced``
       gives +1,710 ps over 20 cells for it and +2,165 ps from the rebuild
       decision, with 8 positions, on the RTL before the gradient stage moved
       into dl_grad_corr. The full build selects over 24 positions, and
       neither dl_grad nor this path has been synthesized at that size.
   * - KI-67
     - Repeated singularity rebuilds when the X main tap sits near the edge of
       the tap window.
     - The zero fill of the mirror can leave the rebuilt bank low, so the
       guard rebuilds again every D + 13 blocks until centroid control moves
       the main tap. Seen in ``unit_grad_sing_full`` (N = 20, reference tap
       18), not in a top-level test.
   * - KI-68
     - ``$stable`` on a combinational vector in a bound checker gave a false
       failure in Verilator 5.052.
     - The dl_grad pruning-lane property failed with its operands at zero
       and passed once a display of the same values was added. The checker
       now compares with registered history. Other checkers that apply
       ``$stable`` or ``$past`` to combinational signals were not reviewed.
   * - KI-73
     - A quarter-turn excursion of the dl_cpr phase estimate that spans one
       pilot is counted as two cycle slips on that output, and the test of
       settings committed in traffic cannot tell these from slips caused by
       a commit.
     - ``top_reconf_eq`` counted two at 7 dB before the header averaging
       and the zone-held DC estimate changed its stimulus, and passes now
       (``top_reconf_eq_10db`` runs it at 10 dB). The guard did not act in
       that run. Its evaluated banks give
       256·(\|re(det)\| + \|im(det)\|)/P between 127.6 and 133.5, against
       128 for a unitary bank, so no evaluation is low, and CNT_EQ.SING reads
       0 before, during and after the guard is on. The two counts are one
       short quarter-turn excursion of the Y phase estimate of dl_cpr at the
       test's Eb/N0 of 7 dB. The unwrap steps by a quarter turn, one pilot is
       decided in the new quadrant (+1) and the next pilot, 16 symbols later,
       in the old one (+3). dl_frame corrects both as specified, so the BER
       check passes. Over the whole run the unwrap takes between 6 and 70
       quarter-turn steps per 1,000 blocks on each output, and nearly all of
       them return before the next pilot. In a run with the guard commits
       210 cycles later, the two corrections fall on the same symbols (37,500
       and 37,509 of Y), so they belong to the noise of the stimulus and not
       to a commit. The ratios come from the determinant test of the RTL and
       of the bit-true model, the slip positions from the bit-true model run
       on the input files of the two runs. A test that tells such excursions
       from slips caused by a commit is proposed.
   * - KI-75
     - CTS adds 4,843 hold buffers to dl_csr, 16 % of its cells.
     - Unit inputs that load a gated bank see the gate's insertion delay
       against the minimum input delay of 140 ps. The flow may use up to 40 %
       of the instance count for hold buffers.
   * - KI-82
     - ``top_qam64`` has little margin: the floating-point model at 8 taps on
       the test's link gives 3.885e-3 over 2\ :sup:`20` bits against the
       bound of 3.924e-3.
     - The floating-point chain is 1.47 dB from the AWGN curve on 64QAM. 16
       and 24 taps give 3.53e-3 and 3.83e-3, and step shifts 12 and 13 give
       4.00e-3 and 4.03e-3, so the taps are not what limits it.
   * - KI-90
     - Mutant M84 survives every test that was run against it. M86 is
       killed by ``top_frame_relock``.
     - M84 makes the dl_frame output path wait one more step after a reset
       before it passes the segment buffer on (``>`` for ``>=`` in the fill
       test), so the first record written after the reset is replaced by
       zeros. That record is the first block from dl_cpr, which is void with
       every output zero for its first ``LAT_CPR`` steps after a reset
       (Carrier Recovery, section 3.8), so the fault cannot be seen at the
       ports of dl_frame or dl_top. It survived ``unit_frame`` and, with the
       fault applied to a copy, ``top_smoke``, ``top_reset_dp``,
       ``top_reset_edges``, ``top_reset_rst``, ``top_dr14``,
       ``top_reconf_frame``, ``top_slip_slow``, ``top_slip_fast`` and
       ``top_frame_loss``. eqy cannot prove it, because the two fill tests
       differ in one state. A proof needs the dl_cpr reset behaviour as an
       assumption and has not been written. M86 turns the expected block of
       a new candidate in VERIFY (a first detection at another lane of the
       expected block) into a block already passed, so the controller waits
       for the sequence number to wrap. ``top_frame_relock`` drives that path
       and fails with the fault: no lock within 4,128 cycles of the structure
       change against its bound of 4,000, where the design locks after 518.
   * - KI-130
     - The FEC sink of the testbench aligns a superframe to any logged
       superframe with at most 40 % of its compared bits wrong, and keeps
       the transmit log while it is not aligned.
     - A superframe of wrong LLRs then aligns to an unrelated superframe from
       the growing log, and the sink counts its bit errors but reports no
       failure. ``top_rate_latency_250`` checks latency only, so a phase with
       half its bits wrong met every check at 2.0 samples per symbol and
       gave a latency offset of whole superframes at 2.5 (KI-63). The
       latency test now logs the bit errors of each phase.
   * - KI-131
     - Verilator 5.052 passes a class member as the result of a class
       function that reads the same member, and clears the result first.
     - ``rate_time = adc_time(adc_count)`` in the testbench fiber read a
       zero time (KI-63). The compiled testbenches of both builds hold no
       other class function whose result is a member that it reads. Module
       functions and the RTL were not searched for the pattern.
   * - KI-150
     - Monitor behaviour that no test drives through the ports of dl_top.
       dl_mon reached 58.0 % toggle coverage in ``make coverage`` on the
       merged tree: dl_mon_events (counters and sticky bits) 13.7 %, dl_mon
       39.7 %, dl_mon_snr 69.4 % and dl_mon_sum 77.5 % of their toggle
       points. Most of the missing toggles are the upper bits of the 16-bit
       counters, which stay small in every test.
     - From the register map the following is not exercised: saturation of
       every counter at 0xFFFF, including SLIP_SYMS stepping past the limit by
       several symbols (the fastest counter, FIFO_DROP, counts one drop per
       superframe, so 65,535 take over four million cycles); a
       CNT_CLEAR in the same cycle as a count, and a W1C in the same cycle
       as the event of its bit, where the specification lets the clear and
       the event win; LOAD_DONE and FOE_CLAMP (KI-62) are never checked as
       set; NV against SIG and NOISE and the SNR floor against the power
       registers are not compared. The interrupt combinations of mask and
       W1C, NV_DEFAULT before the first estimate, NV_UPDATE, EST_COUNT,
       HDR_SEEN, the FIFO_DROP count and CNT_CLEAR are checked by
       ``top_irq_mask`` and ``top_cnt_drop``. The cover points
       ``cg_status_set``, ``cg_counter_full`` and ``cg_irq`` show which of
       these each run reaches.
   * - KI-151
     - Of the mutant rows M92 to M98, drawn on the lines added to dl_foe_da,
       dl_grad_corr and dl_ingress_dc since the table was last drawn, M92,
       M95, M96, M97 and M98 are killed and in CI. M93 and M94 survive
       ``unit_eq``. M97 survived ``unit_ingress`` and is killed by
       ``unit_ingress_ungated``.
     - M93 turns the saturation test ``value > ACC_MAX`` of dl_grad_corr into
       ``>=``, and M94 turns ``mu <= TAP_LSB`` into ``mu < TAP_LSB`` in its
       step shift. Each differs only at the boundary value, where the result
       is the same if the other branch gives ``ACC_MAX`` or a shift by zero
       there. M97 makes the DC register of dl_ingress_dc load only on an
       update, which a gated bank does anyway, so only the ungated build can
       show it. No eqy proof has been written for M93 or M94. The rows of
       dl_grad_corr name ``unit:eq``, which compares the equalizer loop with
       the bit-true model. The lines added to dl_csr and dl_pkg gave no
       candidate line.
   * - KI-160
     - The peak memory of the stopped synthesis runs of earlier releases was
       taken from the timer or read from the process list, and the timer's
       figure can be far below the real one.
     - The timer counts only the processes that are reaped before it
       returns. ``syn/run_unit.sh``, ``syn/top/run_top.sh`` and ``make pnr``
       now also sample the summed resident size of the run's process tree
       every two seconds and record the larger figure. The first dl_cpr_bps
       run, stopped at its limit, gives 717 MB by the timer and 4,848 MB by
       the sampler. A peak shorter than two seconds can still be missed.
   * - KI-201
     - ``SYN_MEM_GB`` and ``PNR_MEM_GB`` limit the address space of each
       process of a run, not of the whole run.
     - The area-script run of dl_cpr_bps held 16.2 GB summed over its
       process tree, Yosys about 4 GB and ABC 12 GB, on a host of 24 GB,
       before ABC failed at its own limit.
