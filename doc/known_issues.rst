..
   =============================================================================
   known_issues.rst : known issues, missed targets and features not yet built
   =============================================================================

Known Issues
============

Every test expected to fail, every missed target, every mutant that survives
its test without an equivalence proof or is proved only under an assumption on
its inputs, and every feature not yet built is listed here with its reason. The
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
   * - KI-27
     - ``top_reset_edges_full_p64`` closed no superframe with abort by
       ``DP_RESET`` on the testbench before this release's change, so the
       check "open superframe closed with abort by DP_RESET" failed. Every
       other check passed, and the beats of both
       segments equal the bit-true model. ``top_reset_dp_full`` and
       ``top_reset_edges_full`` now pass and are listed as pass.
     - reset_dp and reset_edges raise the reset once half of the data pairs
       of the open superframe have reached the sink, so that the rest is
       still upstream of dl_demap. The wait returns at once when it is
       called in the second half of a superframe. In this row it is, and the
       model shows the ``DP_RESET`` write two cycles before the closing beat
       of the 64-beat superframe, whose rest has then left dl_demap. The
       wait now lets such a superframe close first, and with it the row
       passes and is listed as pass, as do ``top_reset_dp_full`` and
       ``top_reset_edges_full`` (by hand on the RTL before the six-tap
       kernel).
   * - KI-40
     - ``top_qam64_full`` now passes and is listed as pass, with 580 errors
       in 166,320 bits (3.49e-3) against its bound of 3.92e-3 on a full
       build of the RTL before the six-tap kernel (by hand, ``make
       targets``). Tracking is reached,
       and every beat and every LLR sign equals the bit-true model.
     - It failed with 4.24e-3 before the DC estimate left out the header
       zones. The bound leaves 64QAM little implementation margin (KI-60).
       The 64QAM penalty target passes (``make penalty-target-64qam``,
       2\ :sup:`21` bits: bit-true model 16.31 dB, floating-point model
       16.11 dB, 0.21 dB against the limit of 0.5 dB) with the DC estimate
       that leaves out the header zones and the start-up settings of the
       Monitor specification.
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
       attempt, and the target passes: bit-true model 11.01 dB,
       floating-point model 10.94 dB (0.06 dB, with the DC estimate that
       leaves out the header zones).
   * - KI-50
     - ``top_fmt_agc_l96``: after QPSK to 64QAM at 24 dB with L = 96 the
       64QAM part has 1 bit error in 144,000 bits (6.9e-6) against the
       AWGN bound of 3e-13 (row of ``make test``, run alone). Lock, AGC gain,
       SIG_X, QPSK and 16QAM meet their checks, and every beat equals the
       bit-true model.
     - The test's carrier phase is steady, so the mean of the known symbols,
       which repeat in every superframe, does not average out. The DC
       estimate restarts at the first lattice and leaves the header zones
       out from then on (Ingress, sections 5.1 and 5.2), which removes the
       header mean. At L = 96 the zones leave one block in 24 to the
       estimate, and the pilots in the used blocks stay in it, of the order
       of sqrt(M)/(L - 64) of the amplitude. The error was not traced
       further. The variants of the DC estimate that were run in the bit-true model
       are listed in the table below.
   * - KI-51
     - ``top_fmt_offset_m16_16qam_s2`` and ``top_fmt_offset_m16_s10``.
       ``top_fmt_offset_m16_16qam_s2``, ``top_fmt_offset_m16`` changed to
       16QAM instead of 64QAM, with ``+seed=2``, has 1 bit error after the
       first change, at W = 8 (row run by hand on the reduced build). The
       change is at superframe 45 of the sink log (``+frame_log``), and the
       wrong bit is bit 776 of the 1,440 of superframe 47, counted in port
       order with X before Y in every pair. It is the sign of the real rail
       of an X symbol sent as (-57, 171) and received as (39, 168). Lock is
       held, no slip is counted and every beat equals the bit-true model.
       With seeds 1 and 3 to 12 the row has no error.
     - The carrier phase of dl_cpr for that X symbol (block 3053, lane 0) is
       76.3 degrees, while the symbols before and after it have 39.6 to 40.1
       degrees. The quadrant count steps at lane 0 and back at lane 1
       (``jump`` set on both), so the blind phase search gave one estimate
       about 53 degrees off and the unwrapping took it as a quarter turn.
       The bit-true model makes the same error with the error mode of each
       symbol taken from its lane (Equalizer, section 5.1) and with the
       former mode, which followed dl_mon and gave CMA to the first 44
       blocks of 16QAM, so it does not come from the error mode. Why one
       window of eight symbols gives that estimate was not traced.

       ``top_fmt_offset_m16_s10`` (QPSK to 64QAM and back, ``+seed=10``)
       counts 6 bit errors, all in superframe 54, the last 64QAM superframe
       before the change back to QPSK, while the Y lanes already run QPSK.
       The windows after both changes have none, and every beat equals the
       bit-true model. On the RTL before the six-tap kernel of dl_interp the
       same seed gave an error in the same superframe from a single X symbol
       turned by 38 degrees, the last X data symbol before the change back,
       where the blind phase search of X ends its window at the segment
       start. With the error mode of each symbol taken from its lane and the
       cubic kernel the row had no error. Both errors are single-window
       outliers of the blind phase search at a change, and neither has been
       traced further.
   * - KI-60
     - ``top_acq_64qam`` and ``top_acq_irq_64qam``: the 64QAM acquisition
       rows at Eb/N0 14.8 dB meet the bound of 3.92e-3 (67 errors of 17,280
       bits) by less than the count noise. With the release dwell of 192
       steps of the start-up settings and the six-tap kernel of dl_interp
       they count 67 errors at +0.0543 and 62 at -0.0543 from the first beat
       (rows of ``make test``), and every beat equals the bit-true model.
       Over the stimulus seeds 1 to 24 (``+seed``), run by hand on the
       reduced build, the two rows count 58.0 and 60.7 errors on average
       (standard deviation 8.6 and 9.2, at most 80 and 75), and 21 and 20 of
       the 24 seeds meet the bound. With the cubic kernel (RTL 04e9b6d) the
       rows count 66 and 53 errors, and over the same seeds 63.9 and 64.2 on
       average with 15 and 16 seeds within the bound.
     - DD-LMS starts at the entry into ACQ_TRACK, and the release dwell holds
       the output until it has converged. In the bit-true model on the recorded
       inputs of twelve 64QAM links at 14.8 dB (seeds 1 to 6 at +0.0543 and
       -0.0543), the DD error power falls from 65 to 98 LSB² in the first 32
       steps to its settled 55 to 65 LSB² within 128 steps. The counted window
       then sees the settled link, which runs at 3.51e-3 (+0.0543) and 3.59e-3
       (-0.0543) over superframes 5 to 40 with the cubic kernel, and any eight
       superframes of the +0.0543 link count 64 to 69 errors. Settled from the
       tenth superframe, the +0.0543 link gives 3.30e-3 with the six-tap kernel
       and 3.43e-3 with the cubic one (``top_freq_250_64qam_pos``). The bound
       is the AWGN curve at Eb/N0 less 1.5 dB, while the 64QAM floating-point
       chain alone is 1.34 dB (penalty target) to 1.47 dB (KI-82) from that
       curve and the bit-true model may add 0.5 dB, so a 64QAM row at 14.8 dB
       meets the bound by chance. The frequency loop (a residual of about 6
       units of 2\ :sup:`-16` turn per symbol), the DC estimate and the
       ``DC_SHIFT`` commit move single superframes by a few errors and are
       not the cause. On the RTL before the six-tap kernel (04e9b6d), on seeds 1 to 12 of ``top_acq_64qam``, run by hand,
       6 runs counted more than the bound with ``+release_dwell=0`` (65 to
       87 errors, 71.4 on average) and 4 with the dwell of 192 steps (54 to
       80 errors, 63.7 on average). The dwell leaves out the two or three
       superframes after the entry into ACQ_TRACK, which carry somewhat more
       than the settled count, so the row passes or fails by count noise
       with and without the dwell and tests the dwell on no seed.
       ``top_acq_16qam`` counted 17 to 34 errors without and 19 to 31 with
       the dwell on the same seeds, within its bound of 50. A dwell of 256
       steps moved the window of ``top_acq_64qam`` to 80 errors of 19,440.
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
       per symbol. ``top_rate_latency_250_full`` passes as well, with no
       restart and no bit error in any phase, at 91 to 93 cycles at 2.0 and
       107 to 109 at 2.5 samples per symbol.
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
       failed the same way, now pass with every beat equal to the model.
   * - KI-71
     - ``top_ingress_link``: with 200 kHz linewidth (scaled per symbol) and
       an offset of 0.002 of the symbol rate, the blind IQ estimates of X
       miss the imbalance by more than 8 LSB on seeds 1, 3 and 6.
     - Over seeds 1 to 6 the X gain is off by -8.3, +1.7, -9.3, -2.3, -3.3
       and -1.3 LSB and the X phase by -4.1, -6.1, -10.1, -5.1, -7.1 and
       -9.1 LSB. AGC, timing lock, BER and slips pass on every seed. Traced
       for ``+seed=1`` with the bit-true model on the row's input, which
       ends at block 3,840 with the estimates the test reads (X gain -32, X
       phase 23). Two effects add up. The phase loop starts from zero with
       a time constant of about 2,048 updated blocks at the test's level
       and the reset ``IQ_SHIFT`` of 10 (Ingress, section 6.2), and the
       zones hold back 23 of every 64 blocks from the lattice start at block
       1,942, so the read comes after about 1.5 time constants, which leaves
       about a fifth of the 28.1 LSB (about 6 LSB) still to come. With
       ``IQ_SHIFT`` 9 forced in the model on the same input the X phase
       reads 27. On top of that the estimates swing with a period of about
       2,700 blocks, the X phase by 3 LSB at ``IQ_SHIFT`` 10 and by 7 LSB at
       9, and the X gain by similar amounts. The offset of 0.002 of the symbol rate
       turns the pseudo-covariance of the repeated known symbols by
       2 x 0.002 x 256 = 1.024 turns per superframe, so it returns almost to
       the same angle every superframe and only rotates once in about 42
       superframes (2,667 blocks). The pilots, which the zones keep, hold
       this slow residue after lock, which accounts for X gain errors of
       both signs. The test's 8 LSB limit is kept.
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
       section 5), and the target passes at 0.21 dB (bit-true model
       16.31 dB, floating-point model 16.11 dB), with 813 errors at
       17.5 dB.
   * - KI-210
     - 64QAM at 2.0 samples per symbol had a BER floor when the sample clock
       was off. With the six-tap kernel of dl_interp the rows of
       ``make targets`` at Es/N0 30 dB have no bit error:
       ``top_kernel_200_64qam_p65_full``, ``top_kernel_200_64qam_m65_full``
       and ``top_kernel_200_64qam_0_full`` in 1,242,108 bits each and
       ``top_kernel_200_64qam_p100_full`` in 1,218,672 bits, at 65 ppm fast
       and slow, on time and 100 ppm fast. ``top_freq_200_64qam_pos_full``
       and ``top_freq_200_64qam_neg_full`` (Eb/N0 14.8 dB, 100 ppm off, random
       gaps) give 2.17e-3 and 2.09e-3 against the bound of 3.92e-3. Every
       beat equals the bit-true model. With the clock 100 ppm fast the
       bit-true model needs 16.21 dB for a BER of 1e-3 and a floating-point
       chain with a windowed-sinc interpolator 16.11 dB, a penalty of
       0.10 dB (``make penalty-64qam-200-ppm``).
     - The cubic kernel that dl_interp had before gave a gain and a delay
       that depend on the fraction μ within the signal band, and a fixed
       fraction is absorbed by the equalizer. At 2.0 samples per symbol with
       the clock off the fraction drifts slowly, the Gardner loop follows
       the delay error and holds the fraction longer where the response is
       worst, and the equalizer trails the moving response, so the errors
       came in bursts once per cycle of the fraction. The six-tap kernel
       keeps its error at least 41 dB below the signal at every μ
       (Interpolator, section 2.2), and no other unit needed a change.
   * - KI-200
     - ``make gate-units`` fails with ``top_smoke`` on the synthesis netlists
       of dl_demap, dl_frame and dl_err (RTL daf9c6c, unchanged in this
       release). ``m_axis_tdata``, ``tkeep``, ``tlast`` and ``tuser`` of dl_demap differ
       from the recording on 2,788 of 6,284 compared cycles in both replays,
       with every output known after reset. ``out.r`` and ``out.dec`` of
       dl_frame are unknown on the first cycle after reset and on 141 cycles
       of 6,271. ``err.e`` of dl_err is unknown on the first cycle after reset
       and on 105 cycles of 6,271. Each count is the same in both replays.
     - The output data registers are datapath registers without reset. The
       testbench of the recording starts them from random values and the
       replay from the forced values or X, so they differ until the first
       live data reaches them. A copy of the bench that compares the stream
       signals of dl_demap only while ``m_axis_tvalid`` is set, as the bench
       does for the block data of dl_foe, replays the same recording exactly
       in both runs, so every mismatch of dl_demap falls on a cycle with
       ``m_axis_tvalid`` low. A copy that compares ``out.r`` and ``out.dec``
       of dl_frame only while ``out.valid`` is set replays it exactly in both
       runs as well, and one that compares ``err.e`` only while ``err.valid``
       is set replays the recording of dl_err exactly in both runs.
       The bench of the flow still compares these outputs on every cycle,
       because the qualification has not been added to it for these units.
   * - KI-285
     - ``top_fmt_offset_m16_full`` and ``top_fmt_offset_p16_full`` failed,
       before the testbench change below, only the check "superframe start block matched to a transmitted
       superframe", at all five commits with 64.0 symbols against the bound
       of 64, with no bit error. ``top_fmt_offset_0_full`` fails "no bit
       error around any change" with 2 of 2,160 bits wrong in superframe 252,
       the eighth in 64QAM at W = 8 and outside the six that the test counts
       after the change. Lock is held, no slip is counted and every beat
       equals the bit-true model in all three rows. ``top_fmt_offset_m1_full``
       and ``top_fmt_offset_p1_full`` pass.
     - The -16 and +16 rows fail on the testbench estimate, whose error is a
       few blocks wide and therefore reaches the quarter-superframe bound in
       the full build (32-symbol blocks, 256-symbol superframe). It takes
       the SEQ value as that of the cycle in which the read returns, one
       cycle late, and the first symbol of the input block that completes
       the start block, which lies 0 to 31 symbols after lane 0, and it
       measures from the earlier output while SF_SEQ marks the later one,
       16 symbols behind. In these two rows one full block also waits in the
       elastic buffer (77 of 128 symbols held at the release in the model),
       which adds a cycle. In the model the target block of every commit
       holds header symbol 0 of the later output of the superframe that the
       testbench chose, at the same place relative to the transmitted
       stream in all five rows, so the DUT and the model agree with the
       specification. The errors of the 0 row are made by the model too,
       and were not traced further. The estimate now takes the setup-phase value, the
       middle of the block span and the later output, which puts the five
       commits of the -16 and +16 rows at 0 symbols and those of the other
       three rows at -16 or -17 symbols by the figures of their runs. With
       that change ``top_fmt_offset_m16_full`` and ``top_fmt_offset_p16_full``
       pass at 0.0 symbols and are listed as pass (by hand). With it the -1
       and +1 rows pass, and the 0 row fails again only on its 2 bit errors.
   * - KI-287
     - 64QAM penalty with a DC offset at the front end: with +2, -1, -1 and
       +2 LSB added to the XI, XQ, YI and YQ rails of the inputs of ``make
       penalty-target-64qam``, the bit-true model needs 16.64 dB against
       16.11 dB for the floating-point model (0.53 dB, target 0.5 dB). The
       figure was taken with a DC estimate that did not restart at the first
       lattice. The present estimate keeps its value at the first lattice of
       that link and sheds the known-symbol share with its leak gear (Ingress,
       section 5.1), and the figure has not been measured with it.
     - The penalty target runs without a front-end DC offset, so the figure
       is of a model study (described under DC estimate variants). The DC
       estimate learns the offset and the mean of the known symbols
       together, and a leak that sheds the latter quickly adds noise to the
       former. The top-level row with a front-end offset on a steady carrier
       phase, ``top_dc_offset_l96_64qam``, is described under KI-301.
   * - KI-301
     - A front-end DC offset is relearnt slowly after the clear of the DC
       estimate at L = 96 in the reduced build. ``top_dc_offset_l96_64qam``
       (64QAM at Es/N0 31 dB on a steady carrier phase with L = 96 and +3,
       -3, -3 and +3 LSB on the XI, XQ, YI and YQ rails) passes with no bit
       error in 14,400 bits counted from 10 superframes after the
       ``DC_SHIFT`` commit, every beat equal to the bit-true model (row of
       ``make test``, run alone). With the equal-weight header estimate it
       counted 337 errors, so that row does not bound the loss. The
       ``top_dc_lock_l96_16qam`` and ``top_dc_lock_l96_64qam`` rows (offsets
       of -10.7, +10.1, +7.5 and -9.4 LSB, bits counted from the first beat,
       seed 1) count, on RTL daf9c6c and 5c55591 alike, 666 errors in 48,240 bits at Es/N0 25 dB and 8,410 in
       72,360 bits at Es/N0 31 dB, with every beat equal to the model, and
       they also miss the IQ estimates (KI-334). The steady-phase row
       ``top_dc_l96_64qam`` passes at seed 1 only after four restarts of the
       acquisition. At seed 2 (``top_dc_l96_64qam_s2``) it counts 238 errors
       in 14,400 bits, and at L = 128 (``top_dc_l128_64qam``) 14 errors in
       28,800 bits, where the row allows 6 (rows of ``make targets`` on RTL
       dfed44c, run by hand). The 16QAM rows pass at L = 96 to 256 on seeds
       1 and 2, and so do the 64QAM rows at L = 160 to 256.
     - At L = 96 in the reduced build the zones leave one block of eight
       samples per superframe, fewer than 64, so the first lock clears the
       estimate (Ingress, section 5.1) and the offset returns with a first
       time constant of 1,024 updates, about 1,024 superframes. The estimate
       taken before the lock holds the offset and, on a steady carrier
       phase, a share of the known-symbol mean, and one block per superframe
       can tell them apart neither quickly nor with a noise that 64QAM at
       Es/N0 31 dB tolerates, so keeping the estimate there fails
       ``top_dc_l96_64qam``. At L = 128 and above in the reduced build, and
       at every L in the full build, the estimate is kept. The share of the
       known symbols in the estimates on a steady phase is the cause of
       KI-302, and its mend, estimates formed on the symbol lattice with the
       known symbols left out, would also serve these rows.
   * - KI-302
     - 64QAM at Es/N0 31 dB on a steady carrier phase has bit errors in the
       full build at every superframe length up to L = 448, where the bound
       of the rows allows none. Errors counted from the first beat in about
       300 superframes, stimulus seeds 1, 2 and 3, on RTL dfed44c with every
       beat equal to the bit-true model (``make targets`` rows run by hand,
       the others with the same plusargs): 1,846 to 3,623 errors at L = 96,
       108 to 642 at L = 160, 5 to 26 at L = 224 and 5 to 43 at L = 256 with
       P = 16, 1 to 25 at L = 224 and 256 with P = 32, 0 to 4 at L = 320
       (six seeds), and none at L = 512 (six seeds). With a carrier offset of
       0.003 of the symbol rate the same rows have 0 errors except 1 in two
       of six runs at L = 256. ``top_acq_short_full_l96_0``,
       ``top_acq_short_full_l160_0``, ``top_acq_steady_full_l224``,
       ``top_acq_steady_full_l256`` and ``top_acq_steady_full_l256_p32_s2``
       fail, and ``top_acq_steady_full_l512`` passes. On RTL 57e16cb
       ``top_acq_short_full_l96_0_s2`` and ``_s3`` count 6,924 and 6,822
       errors and ``top_acq_short_full_l160_0_s3`` 392, while
       ``top_acq_short_full_l96_fo_s2`` and ``_s3`` have none.
     - The DC and IQ estimates of dl_ingress take in the mean and the
       pseudo-covariance of the known symbols, which do not average out on a
       steady phase. At L = 256 the zones leave one block of 32 symbols per
       superframe, always at the same place, and its two pilots (P = 16) set
       a bias of about 2 input LSB on one rail (Ingress, section 5.2). At
       L = 224 no block is used after the first lattice, so both estimates
       hold the header share that they took in before the lock (section
       6.4). Below L = 224 no block is left out. In the bit-true model on the
       inputs of these rows, holding both estimates at zero, which is exact
       for these links, removes every error at every L, and holding the DC
       estimate alone removes all but 1 of the 75 errors at L = 256. No
       setting of the zones, the leak gear or the IQ step that works on whole
       blocks removes the bias, because in the full build every block holds
       a pilot at P = 16 and 32. Averaged over about 350 superframes of the
       same inputs with the header and pilots masked out to within three
       symbols, the DC stays within 0.36 LSB and the IQ gain term within 5
       units of 2^-9 at every L, L = 96 included. The mend is therefore to
       form the estimates on the symbol lattice with the known symbols left
       out one symbol at a time, which needs the superframe positions of
       dl_frame at the gearbox output and has not been built.
   * - KI-334
     - The blind IQ estimates have not reached the front-end imbalance at
       the end of the ``dc_lock`` rows. With IQ gain errors of -0.151 and
       +0.061 and phase errors of -0.029 and +0.131 rad on X and Y, the
       correction needs a gain of 91.3 and -25.3 and a phase of -12.6 and
       71.0 (LSB 2^-9), and the test allows 8. On RTL 5c55591
       ``top_dc_lock_l256_16qam`` ends at a Y gain of -35 and a Y phase of 60, with no bit error in
       57,600 bits from the first beat and every beat equal to the model.
       The L = 96 rows end at an X gain of 72 and 73 and a Y phase of 41 and
       43. On RTL 5c55591 the full-build rows at L = 256 end at an X gain of
       77 and 78 and a Y phase of 42. ``top_dc_lock_full_l256_16qam`` has no
       bit error in 144,000 bits, and ``top_dc_lock_full_l256_64qam`` has 1
       in 216,000 bits, which fails its BER check and was not traced to the
       IQ or the DC estimate. Every beat equals the model in both.
       At L = 96 on RTL 57e16cb, ``top_dc_lock_full_l96_16qam`` and
       ``top_dc_lock_full_l96_64qam`` have no bit error in 48,960 and
       74,160 bits and end at a Y phase of 55 and 54, with every beat equal
       to the model.
     - The gain and phase estimates need about 3,100 and 6,200 used blocks
       to come within 5 % of their fixed point (Ingress, section 6.2), and
       these links lock after 2,200 to 3,500 blocks. From the first lattice
       the zones leave 41 of 64 blocks at L = 256 in the reduced build, 1 of
       8 in the full build and 1 of 24 at L = 96, which stretches the rest
       of the convergence by those factors. The model with the DC estimate
       never cleared ends the full-build 16QAM input at an X gain of 78 and
       a Y phase of 42, so the shortfall is not caused by the DC estimate.
       In the model the Y gain of the L = 256 reduced row lies between -26
       and -30 from the lock to 336 blocks before the end and reaches -35 at
       the end, which was not traced.
   * - KI-336
     - ``top_qam64_full``, ``top_fmt_offset_m16_full`` and
       ``top_fmt_offset_p16_full`` of ``make targets`` fail on RTL dfed44c,
       every beat equal to the bit-true model: 1,234 errors in 166,320 bits
       (BER 7.42e-3 against 3.92e-3), and 4 and 23 errors in the 64QAM
       window 8 of the two format rows, which allow none. All three passed
       before the DC estimate kept its mean through the first lattice.
     - The bit-true models of the commits in between, run on the recorded
       inputs of the three rows, give 559, 0 and 0 errors up to the change
       of the DC estimate and 1,234, 4 and 23 from it on, and no other change
       moves them. The rows run at L = 256 with no front-end DC. Kept with a
       short leak, the estimate settles within a few superframes of the lock
       on the mean of the one block per superframe that the zones leave in
       use, which holds two pilots (KI-302), and its YI rail reaches -2.2 to
       -2.7 input LSB, about 0.4 of the half spacing of a 64QAM rail. The
       cleared estimate of the earlier RTL stayed within 0.39 LSB of zero
       because its first time constant of 1,024 superframes outlasted the
       rows, and it fails the front-end offset of ``top_dc_lock_full_*``
       (KI-301). In the model, DC sums formed on the symbol lattice with
       the known symbols left out give 440, 0 and 0 errors on the same
       inputs (KI-302).
   * - KI-337
     - ``make pnr`` fails, because dl_frame ran out of memory in detailed
       routing, dl_demap, dl_err, dl_ingress, dl_interp, dl_mimo, dl_grad
       and dl_cpr have not been laid out and dl_foe has not been routed. dl_csr, dl_mon and dl_ted of this
       release pass every layout check (README). dl_foe was taken to
       global route with ``PNR_TARGETS=grt`` and four threads, where it has
       +271.1 ps of setup slack at WC and +0.1 ps of hold slack at BC on
       placement parasitics, no slew or capacitance violation and 195,196
       cells. dl_frame (60,544 cells) ran out of a 22 GB cap in the second
       iteration of detailed routing on eight threads, after a peak of
       21.1 GB in the first. After global route it has +108.6 ps of setup
       slack at WC, +0.2 ps of hold slack at BC and four slew violations at
       each corner on placement parasitics. The best figures of the other
       units are their synthesis figures (Implementation chapter, section
       Synthesis).
     - The units are laid out one at a time on the build host, and detailed
       routing takes most of each run and most of its memory. dl_ted (48,185
       cells) took 50 minutes with a peak of 15.7 GB on eight threads, and
       dl_mon and dl_frame ran out of a 12 GB cap in detailed routing on
       four threads, so the memory does not fall in step with the thread
       count. The units not laid out hold 78,817 to 1,064,272 cells after
       synthesis, 2.76 million together, which at the rate of dl_ted is about
       48 hours of layout. By the peak of dl_frame, detailed routing of a
       whole unit above about 60,000 cells does not fit on the 24 GB host
       with the present flow settings. Laying out the repeated modules of
       the largest units once as macros would bound the routing memory of
       each run, and the flow does not do this.

DC estimate variants
--------------------

The variants of the DC estimate tried for KI-50 and for the single bit errors
that ``top_fmt_offset_m16`` and ``top_fmt_offset_0`` then had are listed in the
following table. The row figures are bit errors of the bit-true model,
changed as given, on the input that each row recorded with the RTL whose
estimate had no restart (``+frame_log``, scored with ``frame_errors.py`` over
the windows of the test). The model repeats the testbench figures exactly
with that estimate. A changed model reacts to the same input and register writes, so
where it reaches the first beat later the window holds fewer superframes,
which is noted. The penalty figures are those of ``make
penalty-target-64qam`` and ``make penalty-target-16qam``, with the bit-true
part rerun on the same inputs for each variant and the floating-point figures
of the unchanged run. The variants were run with a copy of the model changed
for the study, which is not kept. The bounds are 0 errors for the
format-change rows, 67
of 17,280 bits for ``top_acq_irq_64qam`` and ``top_acq_64qam``, and 50 of
11,520 and 56 of 12,960 bits for the 16QAM acquisition rows.

.. list-table:: DC estimate variants in the bit-true model
   :header-rows: 1
   :widths: 28 10 12 10 12 14 14

   * - Variant
     - ``fmt_agc_l96``, of 144,000
     - ``fmt_offset_m16``, ``fmt_offset_0``, of 12,960
     - ``acq_irq_64qam``, of 17,280
     - ``acq_64qam``, of 17,280
     - ``acq_irq_16qam``, of 11,520, ``acq_16qam``, of 12,960
     - Penalty 64QAM, 16QAM (dB)
   * - Estimate held in the zones, no restart
     - 77
     - 1, 1
     - 67
     - 81
     - 35, 35
     - 0.17, 0.09
   * - Restart at the first lattice, growth from 8
     - 12
     - 1, 0
     - 69
     - 58 (6 of 8 superframes)
     - 37, 33
     - 0.28, not run
   * - Gear from shift 8 at the first lock
     - 16
     - 1, 1
     - 67
     - 57 (6 of 8 superframes)
     - 37, 33
     - 0.28, not run
   * - Gear from shift 9 at the first lattice
     - not run
     - not run
     - not run
     - not run
     - not run
     - 0.24, not run
   * - Gear from shift 10 at the first lattice
     - as without restart
     - as without restart
     - 67
     - 78
     - not run
     - 0.24, not run
   * - Gear from shift 12 at the first lattice
     - as without restart
     - as without restart
     - 69
     - 80
     - 35, 35
     - 0.17, not run
   * - Shift 8 for 512 updates from the first lattice, then the set shift
     - not run
     - not run
     - not run
     - not run
     - not run
     - 0.27, not run
   * - Restart at the first lattice, growth from 10 (Ingress, section 5.1)
     - 2
     - 0, 0
     - 67
     - 79
     - 36, 32
     - not run
   * - Estimate cleared at the first lattice
     - 0
     - 0, 0
     - 67
     - 77
     - 34, 30 (8 of 9 superframes)
     - 0.14, 0.07
   * - Estimate cleared at the first lock
     - not run
     - not run
     - not run
     - not run
     - not run
     - 0.15, not run
   * - Estimate cleared at the first lattice, gear from shift 4
     - not run
     - not run
     - not run
     - not run
     - not run
     - 0.36, not run

The gear variants without a named restart kept the estimate learnt before
the lock. A gear from a shift of 10 or more then gives the format-change rows
the same estimate as without a gear, because their leak stays at the reset
``DC_SHIFT`` of 10.
In the acquisition rows such a gear only slows the step to ``DC_SHIFT`` 14
after tracking, and even the gear from 12 moves ``top_acq_irq_64qam`` from 67
to 69 errors. That row meets its bound of 67 errors exactly, so any change of
the estimate in early tracking can move it across the bound by chance. The
gear from shift 8 started at the first lock keeps that row at 67 errors but
leaves ``top_fmt_offset_m16`` and ``top_fmt_offset_0`` at 1 error each and
costs the same 0.28 dB.
With the estimate cleared at the first lattice, the other rows that passed
without the restart still pass in the model: ``top_fmt_offset_m1``, ``top_fmt_offset_p1``
and ``top_fmt_offset_p16`` with no error, ``top_freq_250_64qam_neg``,
``top_freq_250_64qam_pos`` and ``top_freq_200_64qam_neg`` with 257, 234 and
254 errors of 71,280 bits (bound 279), ``top_qam64`` with 305 of 92,880,
``top_qam16`` with 113 of 61,920, and ``top_fmt_switch`` and
``top_fmt_switch_16_64`` with no error. ``top_fmt_agc_l1024`` has no error in any of its three formats.

The clear also drops the front-end offset that the estimate learnt during
acquisition. On the inputs of the 64QAM penalty target with a front-end
offset of +2, -1, -1 and +2 LSB added to the XI, XQ, YI and YQ rails (about
9 % of the rail RMS of 22.6 LSB), the bit-true model counts at 15.5 dB
4,868 errors of 2,093,040 bits with the estimate without restart, 4,417
with the restart and growth from 8 and 19,509 with the clear (3,998 without
restart and without offset). The penalty on these inputs is 0.53 dB without
restart and 0.32 dB with the growth from 8, and with the clear the BER stays
above 1e-3 at both points (9.3e-3 and 4.1e-3). After the clear the offset
returns only with the set leak, which is 2\ :sup:`14` updates once the
start-up settings commit ``DC_SHIFT`` 14.

The RTL keeps the estimate at the first lattice and restarts its growth at
9 - log2(LANES), except where the zones leave fewer than 64 samples per
superframe (L = 96 in the reduced build), where it clears the estimate and
grows from 10 (Ingress, section 5.1). It has not been run on the inputs with
a front-end offset above, so its penalty there is not known (KI-287).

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
     - Samples per symbol changed by a commit in traffic on the full build,
       and QAM acquisition with the register reset values
     - Top-level rows run 2.0, 2.25, 2.37 and 2.5 samples per symbol with the
       sample clock 100 ppm off and front-end gaps, in QPSK, 16QAM and 64QAM,
       on both builds, and the full-build rows have run on the current RTL
       (Verification, Rate and Acquisition Figures). Two things are left.
       ``top_reconf_ingress`` commits the rate in tracking on the reduced
       build only, and no full-build row changes the rate in traffic.
       ``top_rate_237_16qam_full`` runs 16QAM at 2.37 samples per symbol
       with the register reset values and fails, because the link is still
       in ACQ_FOE_DA when the test gives up after 200,000 cycles. That state
       has no timeout at reset (KI-56), and FOE_LOOP.KP_SHIFT keeps its reset
       value of 10 where the start-up settings give 12. Why the lock test of
       the state never passes was not traced. On the full build of RTL 04e9b6d, before the six-tap kernel
       the link steps from ACQ_AGC to ACQ_FOE_DA and is still there at
       cycle 200,111. The port carries no beat and no tap snapshot by then,
       and the model over the same cycles gives none either, so the two model
       checks fail with nothing to compare. The row is listed with these
       three failures, "acquisition reaches tracking", "beats and snapshots
       equal to the bit-true model" and "every LLR sign equal to the hard
       decision on its symbol". The same link with the start-up settings
       (``top_rate_237_16qam_startup_full``) tracks at cycle 3,595 with a BER
       of 1.83e-3.
   * - KI-56
     - Reset values of the acquisition timeouts
     - The reset values of ACQ_TIME give ACQ_RDE and ACQ_FOE_DA a timeout of
       zero, so a lock test that never passes holds the machine in that
       state, and their dwells exceed the acquisition budget of the full
       build. The Monitor specification gives a start-up sequence with a
       timeout in every state that meets the budget, and the acquisition
       tests apply it.
   * - KI-58
     - Acquisition target for 16QAM on the full build at +0.0543 of the
       symbol rate
     - With the start-up settings and 2.5 samples per symbol the target is
       met in QPSK and 64QAM at both signs of the offset, with and without
       the sample clock 100 ppm off and front-end gaps, and in 16QAM at
       -0.0543 (first beat at 95,022 symbols, BER 2.15e-3). 16QAM at +0.0543
       reaches frame lock at 77,001 symbols but the first beat only at
       357,153, after two ACQ_FOE_DA timeouts (KI-100), on the RTL before
       the two-window tag and the gradient offset. On this RTL the same row
       reached the first beat at 119,597 symbols with no restart and BER
       1.82e-3 (one run, by hand), so the row passes but stays listed until
       more seeds are run. Every beat of these
       runs equals the bit-true model (Verification, Rate and Acquisition
       Figures). Before the header averaging, the first superframe after
       lock held the BER of 16QAM at -0.0543 at 3.33e-2.
   * - KI-330
     - Acquisition BER in 64QAM at an even polarization mix on the reduced
       build (``top_acq_pol45_64qam``, ``top_acq_polj_64qam``), and in 64QAM
       at Es/N0 26 dB with a rotation by π/4 on the full build
       (``top_acq_pol45_esn0_full_64qam_pos`` and ``_neg`` of ``make
       targets``)
     - The separation test of ACQ_CMA kicks the equalizer off the centre
       spike, and both reduced 64QAM rows meet the acquisition target with no
       restart (first beat at 13,094 and 13,350 symbols). The BER counted
       from the first beat over eight superframes meets the bound of 3.92e-3
       (67 errors of 17,280 bits) with 52 errors at the rotation by π/4 and
       65 for the mix [1, j; j, 1]/√2, by less than the count noise, as the
       other 64QAM rows at 14.8 dB do (KI-60). On the RTL before the six-tap
       kernel of dl_interp the same rows counted 69 and 84 errors. The first
       window of ACQ_CMA spans the build-up after ``ctl.eq_init``, which
       lasts about 350 steps, so the kicks come in steps 515 (real) and 771
       (complex, for the mix only). On the RTL before the six-tap kernel, on
       seeds 1 to 16 at both offsets, run by hand, the first eight
       superframes counted 69.6 errors on average at the rotation, 76.1 for
       the mix and 63.9 at the default rotation of 0.3 rad, which is never
       kicked, and over superframes 9 to 48 the same links settled at
       3.62e-3, 3.86e-3 and 3.48e-3. At the rotation the real kick leaves the
       CMA short of convergence. In the bit-true model on the recorded
       inputs, 1,024 steps of CMA after the kick bring the first eight
       superframes to the level of the default rotation (73.9 to 62.4 errors
       on 8 seeds at +0.0543), but the stay in ACQ_CMA then exceeds the
       acquisition budget of the Monitor specification. Separation windows
       of 128 steps from step 128 of ACQ_CMA fit the budget and kick in step
       259, and they save 0.7 to 3.2 errors on average. The mix gains nothing
       from more CMA after the complex kick. Its DD error power in tracking
       is about 3 % above that of the default rotation on both outputs while
       its bank is healthy, and the cause of this settled excess has not been
       established.

       On the full build of the RTL before the six-tap kernel all twelve rows
       at a rotation by π/4 meet the acquisition target with one real kick
       and no restart, on stimulus seeds 1 to 3, and the 64QAM rows at the
       Eb/N0 of the other acquisition rows pass. The two 64QAM rows at Es/N0
       26 dB miss the BER bound of 7.24e-5 with 1.39e-4 and 1.60e-4 (first
       beat at 103,209 and 86,818 symbols), with their errors spread over all
       eight superframes. By hand at the default rotation of 0.3 rad, without
       the model compare, the same links give 9.07e-5 and 1.28e-4. With the
       six-tap kernel, on a full build of its branch by hand, they count 23
       and 17 errors at the rotation and 17 and 14 at 0.3 rad, against about
       13.6 allowed. The excess is therefore the settled BER of 64QAM at this
       SNR at every rotation, not the acquisition, and its cause has not been
       traced. Every beat of these rows equals the bit-true model.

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
       ``top_acq_full_16qam`` fails the acquisition target this way.
     - Eight headers leave the coarse estimate a spread of about 8 units of
       2\ :sup:`-16` turn per symbol at the 16QAM target SNR (Carrier
       recovery, section 2.12, by calculation), at the edge of what the
       pilot loop holds with ``kp`` 12. ``top_acq_16qam`` (reduced build,
       8 headers) loads 3,573 and 3,563 against a settled 3,551, does not
       pull in on its first attempt and tracks after one restart. In
       ``top_acq_full_16qam`` (+0.0543, 3,558.6 units) the bit-true model,
       replayed on the recorded input, loads 3,573, 3,575 and 3,565. The
       first two residuals do not pull in, and the loop word stands at 3,562
       and 3,581 when ACQ_FOE_DA times out. The third tracks, so the first
       beat comes at 357,153 symbols against the target of 131,072. In
       ``top_acq_irq_full_16qam`` and ``top_acq_full_64qam`` the model loads
       -3,553 and 3,563, within 6 units of the offset, and the link tracks on
       the first attempt. By hand on stimulus seeds 2 to 4 (``+seed``,
       without the model compare) 16QAM misses the target at both signs on
       seed 3, with one restart and the first beat at 230,184 and 240,423
       symbols, and meets it on seeds 2 and 4 (105,262 to 113,454). 64QAM
       meets it at both signs on seeds 2 and 3 (111,406 to 113,454), so
       16QAM misses the target on three of eight runs. Sixteen headers, as
       the penalty links use, do not fit the budget at ``L`` = 2,048.
   * - KI-20
     - CI runs the shorter proofs only.
     - ``formal_interp_plain`` (34 minutes) and ``formal_interp_bmc`` (59
       minutes) pass, but run in ``make formal`` only because of their run
       time.
   * - KI-21
     - Synthesis and timing are not closed at 360 MHz. In the reduced build
       every unit meets 360 MHz before placement with no failing endpoint.
       dl_mon (+480.1 ps), dl_ingress (+1,113.6 ps) and dl_foe (+896.8 ps)
       were run on RTL dfed44c, and the other eight on RTL daf9c6c, whose
       RTL has not changed since except that of dl_frame, which meets
       360 MHz on RTL 0270b7b (+773.5 ps). The closest is dl_interp
       (+477.8 ps).
       dl_cpr is built bottom up from its parts (+942.5 ps). ``make
       synth-grad SYN_BUILD=reduced SYN_LIMIT=9000`` of RTL 57e16cb meets
       360 MHz (+729.6 ps) with no failing endpoint. ``make synth-top`` on
       RTL 7eedbd5, run before that netlist existed, links the other eleven
       with dl_grad as a black box, so it fails, and times the block at
       +474.5 ps with no failing endpoint. The glue step flops, which the unbuffered datapath
       reset net reached before they got their own reset flop, now meet
       360 MHz. The worst path between units has +1,711.9 ps, and the paths
       into and out of dl_grad are not timed.
       The unit figures do not bound the paths through the unit outputs that
       are not driven from a flop (KI-300). The synthesis netlists of dl_csr,
       dl_mon and dl_ted of this release replay ``top_smoke`` exactly with
       the present bench, and those of dl_frame, dl_demap and dl_err match
       wherever their outputs are live (KI-200). The other units have not
       been replayed with it (KI-331), and the whole dl_top netlist has not
       been simulated. No unit has been synthesized in the slice
       build. At full size the slip decisions fail by 209 ps with every input
       charged 555 ps and pass by 234 ps with the 112 ps of the flops that
       drive them, and the whole dl_frame has not been synthesized since they
       were restructured. The phase unwrap, the gradient tree and the demap
       packing pass at full size. The minimum search of the blind phase search
       stopped at its limit and the frame search was stopped, and the window
       sums, the gearbox and the other whole units were not run. The layout
       of the reduced build is listed under KI-337.
     - Synthesis and layout run one at a time on the build host under one lock,
       and one pass over the twelve units takes about 2.5 hours on a loaded
       host. The figures and their make targets are in the Implementation
       chapter.
   * - KI-300
     - ``make unit-outputs SYN_BUILD=reduced`` fails. Seven of the twelve units
       drive 24 output ports (900 bits) from logic or straight from an input
       instead of from a flop, so the boundary budgets of 555 ps on each side
       do not compose. The chain from ``in.step`` of dl_demap through
       ``stat.demap_step`` and ``regs.commit_done`` of dl_csr into the status
       register of dl_mon can hold up to two periods of logic while every
       unit run passes. ``ctl.nv`` of dl_mon is a multiplexer after its
       flops. The outputs of dl_csr and dl_demap that are left follow a unit
       input in the same cycle or are held low by ``rst_n`` at a block port,
       so a flop would move a status bit, an interrupt, a register read or the
       port by one cycle. The outputs of dl_mon, dl_frame, dl_grad, dl_interp
       and dl_ingress have not been reworked in this release.
     - The outputs are listed in the Implementation chapter (Unit Outputs).
       Until they are registered, the per-unit worst slack does not bound
       the paths between units through them, and only ``make synth-top``
       times these paths. On RTL 7eedbd5, with dl_grad linked as a black
       box because it had no netlist of this release then, it gives +1,711.9 ps
       between units and +1,103.2 ps through dl_csr with no failing
       endpoint, with the step pins cut and the paths of dl_grad untimed.
       ``pready`` and ``pslverr`` of dl_csr and
       ``m_axis_tvalid`` of dl_demap are gated by ``rst_n`` so that the
       ports stay low from the first cycle of reset.
   * - KI-331
     - The synthesis netlists of dl_foe, dl_ingress, dl_interp, dl_mimo and
       dl_cpr of this release have not been replayed with ``top_smoke``
       with the present bench, nor has the dl_grad netlist of RTL 57e16cb
       (KI-21). With the earlier bench, which replayed from X alone, the
       dl_mon and dl_foe netlists of RTL fd435a1 failed ``top_smoke`` with
       control outputs unknown, ``regs.count`` and ``regs.status`` of dl_mon
       from cycle 227 and ``stat.foe_freq`` of dl_foe from cycle 1,734.
     - Neither was a missing reset in the RTL. The X of dl_mon came from the
       reset flop ``blocks[1]``, whose synchronous reset synthesis folded
       over the flop's own output into ``(a | q) & (~q | b)``, which is 0 in
       reset but stays X in simulation. The present bench forces every flop
       and latch output to 0 and then to 1 through reset, and compares the
       block data of dl_foe only on live blocks. With it both netlists of RTL
       fd435a1 replay the recording exactly in both runs. The netlists of
       dl_csr, dl_mon and dl_ted of this release replay ``top_smoke`` exactly
       in both runs, and those of dl_demap, dl_frame and dl_err match
       wherever their outputs are live (KI-200). The entry stays open until
       the other units are replayed.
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
     - The cover points include the rate and carrier offset of the
       stimulus, the acquisition states entered and the restarts from each
       state, N_samp crossed with the tap count, the shadowed registers
       committed in tracking, the format crossed with the error mode and the
       estimator per format, the sticky bits, the interrupt and counter
       saturation. The empty bins are settings of the full build (taps above
       8, N_samp above 4, hit by the ``top_prune_full_*`` rows of ``make
       targets``), a step shift above 13, which no row runs, and a negative
       offset beyond the range, which only ``top_rate_limit_foe_neg`` of
       ``make targets`` runs because it takes several minutes. The state
       timeouts, a saturated counter (CNT_ACQ.RESTART) and a negative offset
       up to half the range are hit by ``top_acq_timeout_*`` and
       ``top_rate_225_qpsk_neg``. In ``make coverage`` of ``.ci/run`` on a
       clean clone, 121 of the 141 bins were hit. A failing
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
       pilot is counted as two cycle slips on that output. The test of
       settings committed in traffic compares the count with the bit-true
       model, which takes the same excursion, so it cannot tell a slip that
       the specification makes at a commit from one of noise.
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
       on the input files of the two runs. The check of the reconfiguration
       tests now expects the slips of the model over each span instead of
       none (Verification, Reconfiguration in Traffic), and the log lists the
       cycle of each model slip for review against the commit targets.
   * - KI-75
     - CTS added 4,843 hold buffers to dl_csr, 16 % of its cells, in its
       third layout run.
     - That run gave every input a minimum delay of 140 ps against the ideal
       clock, while its flops and those behind gated banks were clocked later
       by their insertion delay. The present constraints launch every input
       from the clock pin of a flop of the unit's own tree, and the fourth
       run with them added 98 hold buffers. The flow may use up to 40 % of
       the instance count for hold buffers.
   * - KI-82
     - ``top_qam64`` has little margin: the floating-point model at 8 taps on
       the test's link gives 3.885e-3 over 2\ :sup:`20` bits against the
       bound of 3.924e-3.
     - The floating-point chain is 1.47 dB from the AWGN curve on 64QAM. 16
       and 24 taps give 3.53e-3 and 3.83e-3, and step shifts 12 and 13 give
       4.00e-3 and 4.03e-3, so the taps are not what limits it.
   * - KI-90
     - Mutant M84 is proved equivalent only under an assumption on the
       input of dl_frame, the void blocks that dl_cpr sends after a reset.
       No test at the ports of dl_top can kill it.
     - M84 (``>`` for ``>=`` in the fill test of the dl_frame output path)
       raises ``align_live`` one step later after a reset. ``align_live``
       only steps the configuration match of the rotator, so the fault
       would lose a commit whose target is the block shown on ``in`` in the
       second step after the reset. dl_cpr leaves reset together with
       dl_frame, and its first ``LAT_CPR`` blocks are void (Carrier
       Recovery, section 3.8), so that block is never live. The Superframe
       Handling specification states this as an input rule of dl_frame.
       ``m84.eqy`` proves ``align_live`` of dl_frame_path equal in the full
       build with this assumption, and ``make mutants`` runs it. The same
       harness passes in the reduced build when run by hand, and it fails in
       both builds when only the first block after the reset is void. M84
       survived ``unit_frame`` and nine top-level tests.
   * - KI-130
     - The FEC sink of the testbench aligned a superframe to any logged
       superframe with at most 40 % of the bits of its first 64 pairs wrong,
       and kept the transmit log while it was not aligned.
     - A superframe of wrong LLRs could then align to an unrelated superframe
       from the growing log, and the sink counted its bit errors but reported
       no failure. ``top_rate_latency_250`` checked latency only, so a phase
       with half its bits wrong met every check at 2.0 samples per symbol and
       gave a latency offset of whole superframes at 2.5 (KI-63). The sink
       now aligns as given in the Verification chapter (Environment), only to
       a superframe sent after the last one delivered and sampled before it
       left the port, and it reports any superframe no closer to the sent one
       than unrelated data. ``unit_sink`` passes with random LLRs aligned to
       nothing and an earlier superframe refused after a later one. The
       latency rows check the bit errors of every phase. The 83 reduced
       top-level rows of ``dv/tests.txt`` gave the same outcomes, failure
       lines and bit-error counts as on the previous testbench, with no
       sink error. The 15 reduced rows of ``dv/targets.txt`` passed, among
       them ``top_dr14_p77`` and ``top_dr14_p102`` (KI-70).
       ``top_smoke_ungated`` and the full-build rows were not run. No upper latency limit is applied, so after a long hold
       any later superframe is still a candidate.
   * - KI-131
     - Verilator 5.052 passes a class member as the result of a class
       function that reads the same member, and clears the result first.
     - ``rate_time = adc_time(adc_count)`` in the testbench fiber read a
       zero time (KI-63). The compiled testbenches of both builds hold no
       other class function whose result is a member that it reads. Module
       functions and the RTL were not searched for the pattern.
   * - KI-150
     - Monitor behaviour that the top-level tests reach only in part. Many
       of the toggle points of dl_mon that no run reaches are the upper bits
       of the counters in the top-level instances, the upper bits of the
       counter increments and of EST_COUNT, and the ERR_STATUS bits that
       hold no field.
     - Saturation of every counter at 0xFFFF (SLIP_SYMS stepping past the
       limit by four symbols and held under steps of 255, CYCLE_SLIP
       counting two at a time), a CNT_CLEAR in
       the same cycle as a count of every counter, a W1C in the same cycle as
       the event of its bit (the event wins), LOAD_DONE and FOE_CLAMP set,
       ``irq`` one cycle after a sticky bit and its mask, SIG, NOISE, NV and
       the SNR floor against the integer forms of the Monitor section
       (including NV at 1 and at 0xFFFF) are checked only in the dl_mon
       unit testbench (``unit_mon_regs``), because 65,535 counts of the
       fastest event take over four million cycles at the top and the cycle
       of an event cannot be aimed from the APB port. At the top,
       ``top_acq_timeout_agc`` takes CNT_ACQ.RESTART to 0xFFFF and clears it
       while it counts, ``top_rate_limit_foe`` checks FOE_CLAMP and
       ``top_irq_mask`` and ``top_cnt_drop`` check the interrupt combinations
       of mask and W1C, NV_DEFAULT before the first estimate, NV_UPDATE,
       EST_COUNT, HDR_SEEN, the FIFO_DROP count and CNT_CLEAR. In ``make
       coverage`` of ``.ci/run`` on a clean clone dl_mon reached 65.7 % of
       its toggle points (58.1 % before ``unit_mon_regs``). In a merge by
       hand of the earlier run with the new rows it was dl_mon_events
       22.3 %, dl_mon 39.8 %, dl_mon_snr 72.6 % and dl_mon_sum 78.8 %. The instance
       of ``unit_mon_regs`` alone reaches 76.5 %, and the figure counts every
       instance, of which those of the top keep the upper counter bits at
       zero.
   * - KI-151
     - Mutant M94 is killed only by the full-build equalizer testbench
       ``unit_eq_full``, which ``make test`` does not run.
     - M94 turns ``mu <= TAP_LSB`` into ``mu < TAP_LSB`` in the step shift
       of dl_grad_corr, so a step shift of 14 takes the rounding branch. Its
       rounding term is then shifted by 31 places, which leaves it zero in
       the 29-bit step word of the reduced build and sets the sign bit of
       the 32-bit word of the full build, where every step saturates. The
       row therefore names ``unit:eq_full``, whose second segment adapts
       with a step shift of 14 and fails 5,412 of 73,788 comparisons with
       the bit-true model. ``make mutants`` builds that testbench for this
       row. M93 returns ``ACC_MAX`` for a step equal to ``ACC_MAX`` on either
       branch and is proved equivalent for the step width of every build by
       ``m93.eqy``.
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
   * - KI-233
     - The pruning and reconfiguration tests check less than their rows
       suggest in three places.
     - In the prune test the snapshot variable hides the tap count of the
       plusargs, so the test commits every tap count of its list, the first
       one even when it is the count in force, and takes no snapshot at the
       tap count of ``+taps``. NUM_TAPS values that are not a multiple of 4
       are therefore checked through the model comparison only. In the full
       build the BER of the prune test is counted over 7200 bits, so it shows
       only gross failures. reconf_acq commits new dwells and timeouts in
       tracking and prints the state path of the acquisition that follows,
       but does not check the path against them.
   * - KI-201
     - ``SYN_MEM_GB`` and ``PNR_MEM_GB`` limit the address space of each
       process of a run, not of the whole run.
     - The area-script run of dl_cpr_bps held 16.2 GB summed over its
       process tree, Yosys about 4 GB and ABC 12 GB, on a host of 24 GB,
       before ABC failed at its own limit.
   * - KI-332
     - The QPSK part of the acquisition budget allows 1,700 steps of
       ACQ_FRAME for the settled-frequency tag from 500 MHz at Es/N0 10 dB
       (Monitor, Start-up Settings), and that allowance is taken from the
       model, not from a row at that SNR. On this RTL the six QPSK
       acquisition rows of the full build at ±0.0543 of the symbol rate
       (``top_acq_full_qpsk``, ``top_acq_irq_full_qpsk``,
       ``top_acq_corner_full_qpsk_*``, ``top_acq_pol45_full_qpsk_*``, one
       stimulus seed each, run by hand) reach the first beat at 72,492 to
       88,866 symbols against 131,072, where the RTL with the single-window
       tag took 54,047 to 72,496.
     - The allowance rests on pull-ins of the bit-true dl_foe model alone,
       on QPSK blocks of the full build with a constant offset and no other
       impairment, from ±0.054 of the symbol rate at Es/N0 10 dB on ten
       stimulus seeds, run by hand: the tag came 736 to 1,536 updates after
       ``foe_run`` rose, with the loop word 15 to 36 units short of the
       offset. The mean detector error of a window of 32 updates spreads by
       about 20 units there, so a lower SNR or a larger ``C`` lengthens the
       wait.
   * - KI-333
     - ACQ_CMA ends only on a decision of separated outputs, and near an
       even polarization mix the alternating kicks do not always separate
       the outputs within the start-up timeout of 2,048 steps, so the
       acquisition restarts from ACQ_CMA.
     - Seen on the reduced build at 2.0 samples per symbol, Es/N0 18 dB and
       ±0.02 of the symbol rate, run by hand on the RTL with the two-window
       tag: of the 35 acquisitions of seven settle runs, 6 restarted once
       from ACQ_CMA and then tracked, all with ``+pol_random`` at stimulus
       seeds 21 and 42, and every superframe delivered equalled the sent data
       and the model. Each such restart adds about 2,400 steps, which the
       acquisition target of the full build has no room for. The kick
       sequence of the equalizer has not been studied for these states.
       The rows ``top_acq_jones_full_qpsk_s21`` (one restart, first beat at
       150,287 symbols), ``top_acq_mix_full_64qam`` (1,898 bit errors in
       99,360 from the first beat, with no restart) and
       ``top_acq_near45_qpsk_sep`` (one restart) show it on RTL 57e16cb.
       The twelve full-build QPSK rows at real rotations of π/4 - 0.21,
       π/4 - 0.17 and π/4 + 0.22 (``top_acq_near45_full_*``) pass on that
       RTL. The test draws no random carrier phase for a fixed rotation, so
       these rows do not reach the states that restart, and they guard the
       mend only against new restarts.
   * - KI-335
     - Some acquisitions of the full build restart once from ACQ_FOE_DA and
       miss the acquisition target. In 87 runs of the ``acq`` test on RTL
       dfed44c at 2.0 samples per symbol with P = 16, L = 96 to 512, 64QAM at
       Es/N0 31 dB and 16QAM at Es/N0 16.5 dB, carrier offset 0 or 0.003 of
       the symbol rate and stimulus seeds 1 to 6 (run by hand), 8 runs
       restarted after a first frame lock at 60,000 to 68,000 symbols and
       reached the first beat at 192,480 to 203,360 symbols against 131,072.
       They lie at L = 224 to 448, in both formats and at both offsets.
       ``top_acq_steady_full_l224`` is one of them. No run without a
       restart missed the target (worst 127,424 symbols).
     - Every restart is the ACQ_FOE_DA timeout of 2,048 steps. Traced with
       the bit-true model on the inputs of all 87 runs: the 8 restarting runs
       are among the 10 whose ACQ_CMA ended 4 or 260 steps after its dwell
       because of a late kick, which left the equalizer about 260 steps of
       CMA and one RDE window before the header estimate was taken. Their
       coarse loads were 18 to 61 units of 2^-16 turn per symbol off,
       against a pull-in of the pilot loop of about 16 units at kp 12, so
       FOE_PERR stayed above DA_BOUND and no second load is made in the
       state. The 77 runs without a late kick loaded within 15 units. The
       separation decision and the RDE test both pass right after a late
       kick, so neither holds the state. In ``top_acq_steady_full_l224``
       (load 61 units off) each of the 16 headers summed into the estimate
       carries nearly the same error, -345 to -485 units on output 0 and +29
       to +91 on output 1, because the equalizer is still adapting and the
       header is the same in every superframe. Summing the headers therefore
       does not shrink this error, as the spread of Carrier Recovery,
       section 2.12, assumes for independent headers. After the restart the
       same estimate loads within 3 units. Redoing the collection and the
       load once at half the timeout, tried in the model only, avoided 7 of
       the 8 restarts and delayed one run without a restart. A mend needs a
       load that is repeated until the pilot loop pulls in, a wider pull-in
       or an ACQ_CMA exit that waits after a late kick, and has not been
       chosen. The start-up budget of the Monitor chapter leaves 102 steps,
       so a restart always misses the target.
