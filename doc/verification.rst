..
   =============================================================================
   verification.rst : testbench, top-level tests and cover points
   =============================================================================

Verification
============

The top-level testbench ``tb_top`` drives dl_top through its flat ports with
behavioral models of the transmitter, the upstream front end, the fiber and
the FEC sink. The models work in real arithmetic on fixed seeds and hold no
knowledge of the design beyond the Interface chapter. The testbench writes the
input and output files that the bit-true model replays, so every top-level
test can also be compared with the model.

Environment
-----------

The models are plain classes in ``dv/tb`` and run inside the per-cycle
process of ``tb_top``. The following table lists them.

.. list-table:: Testbench models
   :header-rows: 1
   :widths: 18 82

   * - Model
     - Behavior
   * - Transmitter
     - Gray QPSK, 16QAM or 64QAM (``+fmt``) with unit mean data energy and
       the rail labels of the Soft Demapping chapter, superframes of a
       64-symbol header per polarization and ``M`` groups of ``P`` symbols
       that start with a pilot, header and pilots from the programmed pilot
       sequence as QPSK points on the ring of the mean data power. The format
       can change at a chosen superframe. RRC
       shaping with roll-off 0.25 at two samples per symbol, 16 symbols each
       side, normalized to unit power per polarization.
   * - Fiber
     - Residual dispersion as a 15-tap all-pass FIR, DGD between two
       principal axes at 30 degrees, rotation about S3, laser phase noise
       (Wiener) and frequency offset, all at two samples per symbol. A
       phase-noise burst and a forced quarter turn can be placed at chosen
       channel samples. The Jones matrix of the rotation is
       [c, -s·e\ :sup:`-jp`; s·e\ :sup:`jp`, c] with c and s the cosine and
       sine of the angle (``+pol_angle``, 0.3 rad unless given) and p the
       phase (``+pol_phase``, 0 unless given), so an angle of π/4 with a
       phase of π/2 gives the even mix [1, j; j, 1]/√2.
   * - Front end
     - Sampling clock offset in ppm by 24-tap windowed-sinc interpolation,
       X/Y skew, receiver IQ gain and phase imbalance, DC offset, AWGN at a
       given Eb/N0 and 8-bit quantization with a set RMS level. The noise
       level follows the format of the superframe on the line, so each format
       of a run with format changes sees the Eb/N0 of the run. Valid gaps
       (none, random, bursty, long) on top of the gaps that a slow sample
       clock needs, and lane packing per the Input Block Format. Blocks held
       back by a stall can be sent later in every cycle (catch-up), up to a
       set backlog.
   * - FEC sink
     - ``m_axis_tready`` patterns (always, random, bursty, hold). Checks the
       AXI4-Stream handshake, ``tkeep``, the ``tuser`` flags and the framing
       rules of the Output Beat Format, unpacks the LLRs, decides them, aligns
       each superframe with the transmitted ones and counts bit errors.
       Superframes are aligned as given below.
   * - APB master
     - Write, read and expected-error transfers. Addresses and fields come
       from ``sw/dl_regs.h`` at run time, and the regs test takes reset values
       and access types from the register map tables.

A superframe that opens the output, follows a discontinuity or follows a
reset is aligned with the transmitted superframes of its length that come
after the last one delivered, because the output never goes back, and whose
last pair was sampled before the cycle in which it left the port. Holds and
input gaps stretch the latency without a bound, so no upper limit is set.
Each candidate is compared over the whole superframe, and the closest is
taken only when no more than ``n/2 - 4*sqrt(n)`` of its ``n`` bits are wrong
(``n/8`` below 114 bits). By the Hoeffding bound, unrelated data meets this
with a probability under exp(-32) per candidate, and under 1e-7 with the
``n/8`` limit down to 60 bits. Every following superframe
is taken as the next one sent, and the sink reports a failure when it misses
the same limit, since it then carries data no closer than unrelated data.

A test that commits a setting which breaks the link on purpose tells the sink
to expect a loss. The commit lands at the superframe start of its target
block, and the superframes from there until the lock is lost carry wrong data
by design. The window opens at the transmitted superframe that starts at the
target, found from COMMIT_SEQ and SEQ as for a pilot change. Once the test
reads the acquisition restart in CNT_ACQ.RESTART, the window closes at the
next superframe that starts with the discontinuity flag, because the
superframes decided before the restart still drain through the output FIFO
after the read. A superframe that
follows inside the window at or after that superframe, or that aligns with
none while the window is open, is counted apart as lost. Its beats, flags
and LLR ranges are checked, but it is not aligned, adds nothing to the bit
counts and reports no failure. A superframe that aligns ahead of the window
start is checked as usual, and so is every superframe after the window.

The unit bench ``unit_sink`` feeds the sink built superframes and checks
these rules, including a random superframe just ahead of a window, inside
it, after it, and one without the discontinuity flag after the restart.

The fiber settings are given per build at the symbol rate of that build,
``SYMBOLS`` symbols per 360 MHz clock (11.52 GBd full, 1.44 GBd reduced).
Rotation speeds are in rad/s of the Jones rotation angle, so the Stokes
vector turns at twice that rate. Frequency offsets are given as a fraction of
the symbol rate, so a test means the same thing in both builds.

AWGN is added with variance ``2/(m*Eb/N0)`` per complex sample at unit signal
power, with ``m`` bits per symbol and polarization. The ``env`` test checks
this scale against an ideal matched-filter receiver.

Run Files
---------

Every test writes three files into the directory given by ``+outdir``. The
following table lists them. A reset by ``rst_n`` starts a new set in the
subdirectory ``seg1``, because the input file starts at the first cycle after
``rst_n`` rises.

.. list-table:: Run files
   :header-rows: 1
   :widths: 18 82

   * - File
     - Content
   * - ``input.txt``
     - One group per clock cycle: ``W <addr> <data> <strb>`` for each APB
       write that completes in the cycle, then ``I <tdata>`` or ``G``, then
       ``T 0`` or ``T 1`` when ``m_axis_tready`` changes (and in the first
       cycle). ``X <text>`` lines are markers.
   * - ``beats.txt``
     - One line per accepted beat: ``<tdata> <tkeep> <tlast> <tuser>``.
   * - ``snapshots.txt``
     - One line per tap snapshot read back: ``<SNAP_SEQ> <taps_t>``.

All numbers are hexadecimal, most significant digit first. The bit-true model
adds its own files to the same directory (Reference Models, Running).

Tests
-----

Each test runs in the reduced build unless stated, from random initial state
with assertions on, and ends with a line ``TEST tb_top <name>: N passed, N
failed``. BER is counted from the tenth superframe after tracking is reported
(``+settle``), against the QPSK AWGN curve at Eb/N0 less 1.5 dB (``+penalty``)
at 7 dB unless stated. A test that stops making progress is ended by a cycle watchdog
(``+max_cycles``) as a failure. The rows of reset_rst, reset_dp and dr7 run
at step shift 11, and their ``_mu13`` rows run the same tests at step shift
13. The following table lists the tests.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 14 52 20 14

   * - Test
     - Checks
     - Cover points
     - Review row
   * - env
     - Channel BER of an ideal receiver that slices on the grid of the
       format, against the AWGN curve of the format within 25 % (QPSK at
       6 dB, 16QAM at 10 dB, 64QAM at 14 dB), header and pilot amplitude
       within 2 % of the data RMS, quantizer clipping under 1 %.
     - AWGN scale, RRC, Gray labels of every format
     -
   * - qam
     - 16QAM or 64QAM (``+fmt``) from reset to tracking through CMA, RDE,
       frame lock and data-aided FOE, 40 superframes, BER within the AWGN
       curve of the format at Eb/N0 less 1.5 dB (16QAM at 10.5 dB, 64QAM at
       14.8 dB), no loss of lock, abort or slip, two tap snapshots, model
       match, every LLR sign equal to the Gray label of the hard decision
       on its symbol.
     - every acquisition state of 16QAM and 64QAM
     -
   * - cycle_slip
     - A quarter turn of the carrier forced in the middle of a pilot group,
       inside a phase-noise burst of 300 kHz, at 12 dB. The turn reaches
       both polarizations, so one slip is counted in each of CNT_CSLIP.X and
       CNT_CSLIP.Y and two in CNT_ACQ.CYCLE_SLIP, which is their sum. The
       slip is flagged in ERR_STATUS.CYCLE_SLIP, no pair of that superframe
       after the next pilot is wrong, no abort, loss of lock or slip, model
       match.
     - cycle slip in a phase-noise burst
     -
   * - fmt_switch
     - QPSK to 64QAM committed in tracking on a superframe start, with Y
       16 symbols behind X, at 26 dB for QPSK (the same noise is 21.2 dB
       for 64QAM). X/Y offset of 16 symbols found, every superframe after
       the change laid out and decided as 64QAM without a bit error, no
       header miss, loss of lock, abort or slip, model match.
     - format change under traffic
     - R2-5
   * - regs
     - Header offsets equal the register map. Reset value of every register,
       RW fields hold ones and zeros and obey ``pstrb``, RO registers refuse
       writes, W1C and WO behavior, PSLVERR for unaligned, unmapped, RO, locked
       pilot bank, COMMIT while pending, SNAP_REQ while pending and LOAD_TAP
       while a load is pending. DP_RESET clears the pend bits and cancels a
       snapshot and a load with their flags. Access in the first cycle after
       DP_RESET and after ``rst_n`` (one wait state).
     - every mapped register, every error case of the Register Interface
     - DR-6, DR-8
   * - smoke
     - QPSK, CMA, Viterbi-Viterbi at 2.0 samples per symbol from reset to
       tracking, 40 superframes, BER within the AWGN curve at Eb/N0 less
       1.5 dB, no slip, two tap snapshots, model match. The row
       ``top_smoke_taps4`` programs EQ_CTRL.NUM_TAPS to 4, which the
       equalizer clamps to 8, with the same checks.
     - every acquisition state, tap snapshot, tap count below 8
     -
   * - backpressure
     - No drop at 92% random ready. A 120-cycle stall fills the FIFO: drop
       counted, FIFO_DROP set, superframe closed with abort, discontinuity on
       the next one. Framing intact under bursty ready afterwards.
     - FIFO full, abort beat, discontinuity
     - DR-7
   * - reset_rst
     - ``rst_n`` alone in mid-traffic. APB read and an input block in the
       first cycle after it, registers and counters back at reset values,
       tracking again and BER, model match on both sides of the reset.
     - reset under traffic
     -
   * - reset_dp
     - DP_RESET alone in mid-superframe, once half of the data pairs of the
       open superframe have reached the sink. Acquisition held, no block
       released, open superframe closed with abort, registers and counters
       kept, access in the first cycles after it, tracking again and BER.
     - reset under traffic
     - DR-7
   * - reset_short
     - ``rst_n`` low for exactly one cycle in mid-superframe, after IRQ_MASK,
       an unused ACQ_TIME, the tap targets and the LOAD_TAP words were given
       values other than their reset values. Every RW, WO and shadowed
       register of the register map, ACQ_TIME, LOAD_TAP and both pilot banks
       read their reset values, the counters read 0 and ``irq`` is low.
       Tracking again after the link is programmed, BER, no slip, model match
       on both sides of the reset.
     - one-cycle reset under traffic, checkers across it
     -
   * - load_early
     - A tap load at each target t from 1 to UPD_DELAY after a datapath
       reset, with the input held off across the reset and the acquisition
       held in ACQ_AGC. TAP_REQ_SEQ holds t and t - 1, LOAD_DONE is set
       before REL_SEQ passes t + LEAD_K and with REL_SEQ at t - 1 or later,
       no LOAD_CANCEL. The snapshot of block t - 1 holds the zero bank of the
       reset and a snapshot LEAD_K ahead holds the loaded bank. Model match.
     - tap load in the first D blocks after reset
     -
   * - dc_steady
     - 16QAM or 64QAM with no carrier offset or phase noise at Es/N0 31 dB
       (Eb/N0 25.0 and 23.2 dB), P = 16 and L = 96 or 256 (``+groups``),
       with the start-up settings and DC_SHIFT 14 committed once TRACK is
       set. From reset, or from QPSK with the format committed in tracking
       (``+from``), and once at L = 96 with a front-end offset of 3 LSB per
       rail (``+dc_lsb``). The singularity guard is on in the 64QAM rows from
       reset at L = 96 (``+sing``). Errors are counted over ``+frames``
       superframes from ``+settle`` superframes after the last commit and
       must not lie far above the AWGN curve of the format at Eb/N0 less
       1.5 dB (at most 6 errors here). No loss of lock or slip, model match.
     - steady mean of the known symbols, front-end offset on a QAM link
     -
   * - dc_lock
     - 16QAM or 64QAM from reset with the start-up settings, DC_SHIFT 14
       committed once TRACK is set, a carrier offset of 0.003 of the symbol
       rate (``+fo``), P = 16 and L = 96 or 256. The front end adds an
       offset to each rail (``+dc_xi``, ``+dc_xq``, ``+dc_yi``, ``+dc_yq``,
       -10.7, +10.1, +7.5 and -9.4 LSB in the rows), IQ gain errors of
       -0.151 and +0.061 and IQ phase errors of -0.029 and +0.131 rad on X
       and Y (``+iq_gain_x``, ``+iq_angle_x`` and so on), and a Y delay of
       28/16 sample (``+skew_y``) that SKEW corrects. 16QAM runs at Es/N0
       25 dB and 64QAM at 31 dB. Bits are counted from the first beat over
       ``+frames`` superframes and must lie within the AWGN curve of the
       format at Eb/N0 less 1.5 dB, which at these levels allows no error.
       No loss of lock or slip, IQ gain and phase estimates of both
       polarizations within 8 LSB of the correction that the front end
       needs, model match.
     - front-end offset through the first lock
     -
   * - dr6
     - New pilot bank, structure and CPR window committed in tracking, a
       snapshot requested, then DP_RESET. Pend flags clear, snapshot cancelled
       with SNAP_CANCEL, COMMIT_SEQ kept, new bank active and read by dl_foe,
       lock and BER with the new structure.
     - commit against reset
     - DR-6
   * - dr7
     - DP_RESET while a beat waits for ``tready``. The beat stays valid and
       unchanged, the superframe closes with ``tlast`` and abort, output
       resumes with the discontinuity flag.
     - stalled beat under reset
     - DR-7
   * - dr1
     - Sample clock 100 ppm slow at 2.0 samples per symbol with random,
       bursty and long gaps over 60 superframes: no slip, BER, model match.
     - extra interpolant pair, buffer drain in gaps
     - DR-1
   * - ingress
     - DC offset, IQ imbalance, Y lagging X by 2.5 samples with SKEW set to
       -40, and the clock 50 ppm fast, each selectable by plusarg. AGC settled and gain
       within 8% of the target, IQ estimates within 8 LSB of the injected
       imbalance, timing lock metric under its threshold, no clamp, no slip,
       BER, model match.
     - every ingress correction, timing with clock offset
     -
   * - foe
     - Frequency offset of 0.01 of the symbol rate with programmed loop
       shifts. FOE_STAT within 5% of the offset, no clamp, BER, model
       match.
     - frequency acquisition
     - DR-11
   * - latency
     - Input sample at the centre of each data symbol to the cycle its LLR
       is accepted, with ``tready`` high and no gaps. At most 200 cycles and
       the same for each slot position in every superframe, for tap counts
       8 to ``MAX_TAPS``, windows 8 to 64 and ``N_samp`` from 4 to
       ``SYMBOLS``. The bit errors of the six superframes after tracking in
       each mode stay below ``b*n + 6*sqrt(b*n) + 6`` of ``n`` bits at the
       bound ``b``, because so few bits cannot test the curve itself.
       Model match over all the modes of the reduced build.
     - every tap count and window
     -
   * - tracking
     - BER at Eb/N0 = 7 dB at rest and at 100 krad/s about S3, over
       2\ :sup:`21` bits each, no more than 10% apart (full build, ``N_samp``
       8, 16 and 32). ``+err_mode`` forces an error mode through
       ERR_CTRL.ERR_FORCE by a commit once tracking is reached.
     - fast rotation
     - DR-10
   * - slip
     - Front-end stall of six blocks, then catch-up at full input with the
       sample clock 1000 ppm slow (``top_slip_slow``) or fast
       (``top_slip_fast``). Slow: slips counted in CNT_SLIP and CNT_SHIFT,
       EB_SLIP set, ``irq`` high until it is cleared, the open superframe
       closed with abort in its middle, realigning shifts executed, swap and
       X/Y offset kept, output resumed with the discontinuity flag, then no
       further slip. Fast: no slip, no abort. BER and model match in both.
     - buffer overflow, slip marking, realignment
     - R2-2
   * - dr2_shift
     - Centroid control committed in tracking with threshold 0 and
       persistence 1 until at least three shifts have executed, then switched
       off. CENT_SHIFT counted, superframes complete and aligned through the
       shifts, no header miss, loss of lock, cycle slip or slip, BER, model
       match.
     - centroid drop and repeat under traffic
     - DR-2
   * - dr6_wrap
     - New header and pilot sequences committed with a bank swap when the
       commit target lies beyond the wrap of the block sequence number, with
       11 pilot groups so that the superframe length does not divide
       2\ :sup:`16`. Target on the superframe grid, commit done after the
       wrap, new bank active and read by dl_foe, the transmitter switching at
       the target superframe without a header miss, BER, model match.
     - sequence wrap with a pending commit
     - DR-6
   * - dr7_burst
     - SLIP_BURST set to 1, then a stall and catch-up with the sample clock
       1000 ppm slow. SLIP_BURST and ACQ_RESTART set, restart counted, the
       open superframe closed with abort in its middle, tracking again,
       output resumed with the discontinuity flag, BER, model match.
     - slip burst restart
     - DR-7
   * - dr8_pilot
     - Two header and pilot sequence changes committed with bank swaps under
       traffic. The released bank refuses writes until dl_foe has switched,
       then accepts them. No header miss, loss of lock or cycle slip, BER,
       model match.
     - pilot bank swap under traffic
     - DR-8
   * - throughput
     - Input valid in every cycle at exactly 2.0 samples per symbol and
       ``tready`` always high, over at least 2\ :sup:`17` symbols after
       tracking (``+symbols``). The window runs between two closing beats and
       must last no more than four cycles beyond its symbols divided by
       ``SYMBOLS``, with every input block accepted, one full beat per clock
       outside header and pilot positions, no slip, drop or abort, and BER.
     - sustained full rate
     -
   * - frame_loss
     - Random headers sent by the transmitter in as many consecutive
       superframes as FRAME.MISS_LIMIT gives, with only FRAME_LOSS enabled in
       IRQ_MASK. ``irq`` high, STATUS.FRAME_LOCK clear and the acquisition out
       of tracking, FRAME_LOSS and ACQ_RESTART set, one loss in CNT_LOCK.LOSS,
       MISS_LIMIT misses in CNT_HDR.HDR_MISS and one restart in
       CNT_ACQ.RESTART. ``irq`` low after FRAME_LOSS is cleared, lock again
       with one more entry in CNT_LOCK.LOCK, no further loss, 20 superframes
       (``+frames``), BER, no slip, model match.
     - loss of superframe lock, reacquisition
     -
   * - fmt_agc
     - QPSK to 64QAM, back and on to 16QAM in tracking with the AGC running,
       P = 16 and L = 96 or 1024 (``+groups``). Lock held, AGC gain within
       3 % and SIG_X within 10 % of the reading before each change, BER of
       each format from the first full superframe after its change, model
       match.
     - format changes in tracking
     - DR-12
   * - fmt_offset
     - QPSK to 64QAM and back with the Y stream sent ``+offset`` symbols
       behind X (-16, -1, 0, +1, +16), first at W = 8, then at W = 64, at
       26 dB. No bit error around any change, no slip, lock held, model
       match.
     - window restart at a format change
     - DR-13
   * - burst_slip
     - A short laser phase-noise burst (40 MHz over 24 symbols) with no
       forced turn, QPSK at 12 dB or 16QAM at 18 dB. One slip counted per
       polarization, correct LLRs after the segment, model match.
     - cycle slip from phase noise
     -
   * - rate
     - One rate (``+sps`` 2.0, 2.25, 2.37 or 2.5) with the sample clock
       100 ppm off (``+ppm``), front-end gaps and a carrier offset
       (``+fo``, as a fraction of the symbol rate), in any format. BER,
       frequency estimate, no clamp, no slip, lock and model match.
     - rate, offset sign and magnitude
     - DR-1, DR-11
   * - rate_latency
     - Every mode at 2.0 samples per symbol, then the same at ``+sps``. The
       latency of every marked sample lies within the bound of the
       Interpolator specification, section 9.1. The bit errors of each phase
       stay below the limit of the latency test.
     - latency above 2.0 samples per symbol
     -
   * - rate_limit
     - A carrier offset beyond the range (``+limit=foe``) or a rate beyond
       the timing range (``+limit=ted``). The clamp bit and interrupt are
       set, acquisition restarts through its timeout at least twice and
       never hangs, the register port answers, and a tap snapshot matches
       the model. A 16QAM or 64QAM header load clips, and the link never
       enters tracking. QPSK normally locks to the alias without the clamp
       bit but can reach the clip and track on the residual (Carrier
       Recovery, section 2.13), so for QPSK the test accepts both and checks
       that tracking comes only with the clamp bit and its interrupt.
     - loop limits, timeout restart
     -
   * - acq
     - Symbols from the end of reset to frame lock and to the first beat the
       sink accepts, with 0.0543 of the symbol rate at 2.5 samples per
       symbol and the start-up settings, against 131,072 symbols. With
       ``+irq`` the lock interrupt and the counters are checked against the
       state path seen. ``+lock_limit`` bounds the wait for frame lock and
       for the first beat (200,000 cycles unless given). For 16QAM and
       64QAM, DC_SHIFT 14 is committed as soon as ACQ_TRACK is read, within
       the release dwell.
     - acquisition paths
     - DR-15
   * - acq_timeout
     - ACQ_TIME of one state (``+state``: agc, timing, cma or rde) gets a
       timeout (``+timeout``) 64 steps below its dwell, so the state can end
       only by its timeout. The machine restarts at least four times and
       never passes the state, ACQ_TIMEOUT, ACQ_RESTART and the interrupt
       are set, TRACK is not. With ``+saturate`` and a timeout of 1 in
       ACQ_AGC every step restarts, CNT_ACQ.RESTART reaches 0xFFFF and stays
       there, and CNT_CLEAR starts it again from zero. The link then reaches
       tracking with the timing restored under ``DP_RESET``. No model
       compare.
     - state timeouts, counter saturation
     -
   * - reconf_eq, reconf_ingress, reconf_acq, reconf_frame, reconf_fmt
     - Settings committed in tracking, grouped by unit: tap count, N_samp,
       step shift, leakage, freeze, centroid, guard, window, estimator,
       error mode and radius; AGC, IQ, skew, rate and loop gains; SNR floor,
       dwells and timeouts; pilot structure and sequence; format. Lock kept
       where the CSR specification says so, restart where it says so, model
       match. After each format change the bit errors of the six superframes
       since the commit stay below ``b*n + 6*sqrt(b*n) + 6`` at the 16QAM
       bound. Reconfiguration in Traffic gives the row of each setting.
     - settings changed in traffic
     -
   * - reconf_restart
     - With the sample clock 1000 ppm slow (``+ppm``), three settings
       committed in tracking at values that the line does not match: a slip
       burst of one event followed by a stall, a header and pilot sequence
       that the transmitter does not send, and 2.25 samples per symbol
       against 2.0 on the line. Each restarts the acquisition with its
       sticky bits and counters, the matching value is committed back in
       acquisition, tracking again, BER, model match. The superframes from
       the target of the last two commits to the first superframe after the
       restart are expected lost at the sink (Environment).
     - restart by a commit
     -
   * - reconf_length
     - P and M committed in tracking for a superframe of 320 symbols while
       the transmitter keeps 256. The acquisition restarts through the lock
       lapse within twice the ACQ_FRAME timeout in cycles, with FRAME_LOSS
       and ACQ_RESTART set and one loss counted, the line's structure is
       committed back, tracking again, BER, model match.
     - restart by a commit
     -
   * - reset_edges
     - ``rst_n`` and ``DP_RESET`` alone in mid-superframe, once half of the
       data pairs of the open superframe have reached the sink, with an APB
       access and an input beat in the first cycle after each reset ends.
       ``DP_RESET`` closes the open superframe with abort, and both
       segments are compared with the model.
     - resets
     -
   * - dr14
     - ``DP_RESET`` at each block from COMMIT to the landing of a commit that
       changes P, M and the pilot sequence (``+dr14_from``, ``+dr14_to``,
       ``+dr14_step``). Lock on the new frame, no false slip, a write to the
       released bank accepted and to the new bank refused in the first cycle
       after the reset, model match.
     - pilot bank at reset
     - DR-14
   * - prune
     - Acquisition with ``+nsamp`` positions and NUM_TAPS = ``+taps``, then
       tap counts 8 to ``MAX_TAPS`` and back in steps of 4 committed in
       tracking. Lock, header and restart counters kept and cycle slips as
       the model at every commit, window and centred main tap in a snapshot
       after each, BER, model match.
     - pruning settings
     -
   * - ingress_link
     - As ``ingress``, with laser phase noise and a small carrier offset,
       model match.
     - IQ estimate on a moving carrier
     -
   * - sing
     - A tap load whose Y rows copy the X rows under S3 rotation. The
       rebuild at the load block plus 13, the mirror checked against the
       testbench's own formula, one event counted, sticky bit and
       interrupt, no restart or loss, BER, model match. With ``+meet=1`` a
       second load at the rebuild block cancels it.
     - singularity rebuild
     - DR-5
   * - irq_mask
     - Without traffic, NV shows NV_DEFAULT with NV_VALID and EST_COUNT
       zero. A snapshot and a tap load aimed far ahead and
       cancelled by ``DP_RESET`` set SNAP_CANCEL and LOAD_CANCEL. ``irq`` and
       IRQ_PEND follow IRQ_MASK: low with the mask clear, high with one bit
       enabled, kept high by the other bit after a W1C of one, unchanged by a
       W1C whose byte strobe is low, low after the mask is removed with the
       sticky bit kept, high again when the mask is written over the set bit,
       low after the last W1C.
     - interrupt mask and clear
     -
   * - cnt_drop
     - In tracking STATUS.NV_VALID, ERR_STATUS.NV_UPDATE, EST_COUNT and
       CNT_HDR.HDR_SEEN show the estimates and headers. Then the sink holds
       ready low for 20,000 cycles (``+hold``), so the FIFO fills and the
       first beat of every superframe that starts is dropped.
       CNT_SLIP.FIFO_DROP equals the input blocks of the hold divided by the
       superframe length in blocks within three, no elastic-buffer slip,
       FIFO_DROP sticky, no drop after the hold, and CTRL.CNT_CLEAR clears
       the counters but not the sticky bits. No model compare.
     - FIFO drop counter and counter clear
     -
   * - frame_relock
     - The transmitter sends superframes of 257 symbols (one pilot group of
       193) against the programmed 256 from the start of ACQ_FRAME for 1,500
       cycles (``+misaligned``), so each repeat of a header candidate lies one
       lane later in the expected block. No lock in that time. Then the
       transmitter returns to the programmed structure with the same header,
       and lock follows within 4,000 cycles (``+bound``), which covers the
       lock budget of about 600 blocks of the Superframe Handling
       specification. Four superframes received, their bit errors from the
       first beat not far above the QPSK curve (``b*n + 6*sqrt(b*n) + 6``),
       no slip, model match.
     - new candidate in VERIFY
     -
   * - relock
     - QPSK from reset with the start-up settings and a carrier offset,
       then three restarts in tracking (``+relocks``): ACQ_LIMIT.SNR_FLOOR
       of 0xFFFF committed until CNT_ACQ.RESTART counts and SNR_LOW is set,
       then 0 committed. After each relock tracking again, at least five
       superframes (``+early``) delivered, and every superframe delivered
       since reset aligned with a sent one, so a superframe turned by a
       quarter turn fails in the sink. CNT_CSLIP after each release is
       printed. BER not far above the AWGN curve, no slip, model match.
     - output release after a restart in tracking
     -
   * - release_qam
     - 16QAM or 64QAM from reset with the start-up settings, DC_SHIFT 14
       committed once TRACK is set. The bit errors of each of the first ten
       superframes (``+frames``) from the first beat are printed, and their
       sum must not lie far above the AWGN curve of the format at Eb/N0
       less 1.5 dB. Model match.
     - output release of 16QAM and 64QAM
     - DR-15
   * - release_first
     - 16QAM or 64QAM from reset with the start-up settings, DC_SHIFT 14
       committed once TRACK is set. The bit errors of every superframe from
       the first beat are printed. With ``+clean`` none of the first
       ``+early`` superframes may carry an error. Otherwise the rate of the
       ``+settled`` superframes that follow a gap of ``+gap`` is taken as the
       settled rate ``r``, and each of the first ``+early`` superframes of
       ``n`` bits may carry at most ``m + 4*sqrt(m) + 4`` errors with
       ``m = r*n``. Model match.
     - output release of 16QAM and 64QAM after DD-LMS has settled
     - DR-15
   * - acq_offset
     - Acquisition from reset with the start-up settings on a link given by
       plusargs: DGD (``+dgd``), polarization (``+sop``), Y delay
       (``+pol_delay``), linewidth (``+linewidth_rel``, times the symbol
       period), input valid and FEC ready percentages, singularity guard and
       header average. FOE_STAT is read with every state poll, and its first
       jump of more than 64 units is the coarse load, which must lie within
       ``+load_tol`` units of the offset. ACQ_FOE_DA must be left only to
       ACQ_TRACK, the first beat must come within 131,072 symbols, and
       FOE_STAT must match the offset after six superframes. Model match.
     - coarse header estimate on an impaired link
     - DR-15
   * - settle
     - QPSK from reset with the start-up settings, then four restarts in
       tracking (``+relocks``) by the cause of ``+cause``: ACQ_LIMIT.SNR_FLOOR
       of 0xFFFF committed until the restart and then 0 (``snr``), a pilot
       period that the line does not carry committed until the lock lapse
       restarts the acquisition and then the line's period (``lapse``), or
       CTRL.DP_RESET in the middle of a superframe (``dp_reset``). After the
       first acquisition and after each restart, tracking again and at least
       five superframes (``+early``) delivered. Every superframe delivered
       from the restart on must align with a sent one, and its bit errors
       must stay within ``m + 4*sqrt(m) + 4``, where ``m`` is its bits times
       the AWGN rate at Eb/N0 less 1.5 dB. FOE_STAT at the entry into
       tracking and the errors of each superframe are printed.
       ``+pol_random`` draws the Jones rotation, its phase and the carrier
       phase from the stimulus seed. No slip, model match.
     - output release after settling, after reset, restarts, lapses and
       datapath resets
     - DR-15

Reconfiguration in Traffic
--------------------------

Every shadowed setting is committed at least once while the link is
tracking. After each commit the test waits until the target block has left
the last stage and checks that tracking and superframe lock are kept, that
the header miss, loss and restart counters are unchanged, and that
CNT_ACQ.CYCLE_SLIP has risen by the slips of the bit-true model over the
same span. Each row below
compares its beats and snapshots with the bit-true model, except
``top_dr6_wrap``, whose comparison is the row ``top_dr6_wrap_model`` of
``make targets``. In the reduced
build ``MAX_TAPS`` is 8 and ``S`` is 4, so the tap-count and N_samp commits
of ``top_reconf_eq`` write the value already in force, and these two
settings change in traffic only in the full-build rows. The following table
gives the rows that commit each setting.

.. list-table:: Settings committed in tracking
   :header-rows: 1
   :widths: 26 42 32

   * - Setting
     - Values committed
     - Rows
   * - Tap count (EQ_CTRL.NUM_TAPS), window centred
     - 12 to 24 and back to 8 in steps of 4, each checked in a snapshot.
       The prune rows do the same from 8 after acquiring at NUM_TAPS 8 to
       24, at every N_samp from 4 to 32.
     - ``top_reconf_eq_full``, ``top_prune_full_*``
   * - N_samp (EQ_CTRL.NUM_SAMP)
     - 32, 4, 8 and 32
     - ``top_reconf_eq_full``
   * - Step shift (EQ_CTRL.MU_SHIFT)
     - 10, 12 and back to 11
     - ``top_reconf_eq``, ``top_reconf_eq_10db``, ``top_reconf_eq_full``
   * - Leakage (EQ_LEAK)
     - Shift 18, enabled, disabled
     - as step shift
   * - Freeze (EQ_CTRL.FREEZE)
     - Set with a snapshot taken, then cleared
     - as step shift
   * - Centroid control (CENTROID)
     - Enabled and disabled at thresholds that never act. Threshold 0 and
       persistence 1 until three shifts have run.
     - as step shift, ``top_dr2_shift``
   * - Singularity guard (SING)
     - Enabled and disabled
     - as step shift
   * - CPR window and estimator (CPR)
     - Window 16, 64 and back to 32, blind phase search on and off
     - as step shift
   * - Error mode override and CMA radius (ERR_CTRL)
     - CMA, RDE and DD forced, radius 0x1F0 and back, override cleared
     - as step shift
   * - Pilot period, group count and sequence (FRAME, PILOT_SEL, PILOT)
     - P and M to 32 and 8, the sequence alone, then 16 and 12, each with a
       bank swap. Sequence changes at the same structure.
     - ``top_reconf_frame``, ``top_reconf_frame_full``, ``top_dr8_pilot``,
       ``top_dr6_wrap``
   * - Header threshold and miss limit (FRAME)
     - 100 and 3, 104 and 6
     - ``top_reconf_frame``, ``top_reconf_acq``
   * - Format (EQ_CTRL.FMT with the CMA radius of the format)
     - QPSK to 16QAM and back. QPSK, 16QAM and 64QAM in the other rows.
     - ``top_reconf_fmt``, ``top_reconf_fmt_full``, ``top_fmt_switch*``,
       ``top_fmt_agc_*``, ``top_fmt_offset_*``
   * - AGC (INGRESS, AGC_TARGET)
     - Shift 5, freeze, target 0x1100 and back to 0x1000
     - ``top_reconf_ingress``, ``top_reconf_ingress_full``
   * - DC and IQ correction (INGRESS, IQ_GAIN, IQ_PHASE)
     - DC shift, off and on. IQ shift, freeze, fixed gain and phase by
       override, blind again, off and on.
     - as AGC
   * - Skew (SKEW)
     - 1 and back to 0
     - as AGC
   * - Samples per symbol (TED_SPS)
     - One LSB above 2.0 and back
     - as AGC
   * - Timing and frequency loop gains (TED_LOOP, FOE_LOOP)
     - Proportional and integral shifts, freeze and release of each loop
     - as AGC
   * - SNR floor, slip burst, timing lock threshold (ACQ_LIMIT)
     - Floor 1, burst 8, threshold 40
     - ``top_reconf_acq``, ``top_reconf_acq_full``
   * - Noise default and lock tests (NV_DEFAULT, ACQ_LOCK)
     - NV 0x0300, RDE threshold and window, DA bound
     - as ACQ_LIMIT
   * - Dwells and timeouts (ACQ_TIME)
     - All seven pairs. Apart from the ACQ_FRAME timeout, which sets the
       lock lapse, they are not used in tracking and govern the acquisition
       after the restart that follows.
     - as ACQ_LIMIT

Noise alone can take the phase estimate of dl_cpr a quarter turn away and
back between two pilots, which dl_frame counts as two slips, so no fixed
count can be expected. The model runs on the same input and writes the cycle
of each slip pulse. The span of a check runs from the read of the counter at
the last baseline to the read of the check, both in input-file cycles, and
the comparison is made once the model has run. A model slip within six
cycles of either read may be counted on either side, because the read task
and the per-cycle logging process do not run in a fixed order within an
edge. Without the model (``+model=0``) the check fails. A slip that the
specification itself makes at a commit is taken by the model as well and
passes this check, so the log lists the cycle of every model slip in a span
for review against the commit targets.

The Register Interface specification (Commits in Traffic) names the
settings that can restart the acquisition. The following table gives the
row that commits each of them in tracking at a value that the line does not
match.

.. list-table:: Settings that restart the acquisition
   :header-rows: 1
   :widths: 30 40 30

   * - Setting
     - Committed value and result checked
     - Row
   * - ``snr_floor``
     - 0xFF00, restart with SNR_LOW and ACQ_RESTART, tracking again after
       the floor is cleared
     - ``top_reconf_acq``
   * - ``slip_burst``
     - 1, then a stall makes slips. Restart with SLIP_BURST and
       ACQ_RESTART.
     - ``top_reconf_restart``. ``top_dr7_burst`` sets the limit before
       acquisition.
   * - Pilot sequence that the transmitter does not send (PILOT_SEL)
     - Restart with FRAME_LOSS and ACQ_RESTART, one loss counted
     - ``top_reconf_restart``
   * - Superframe length that the transmitter does not send (FRAME)
     - Restart by the lock lapse with FRAME_LOSS and ACQ_RESTART, one loss
       counted
     - ``top_reconf_length``
   * - ``sps`` far from the line rate
     - 2.25 against 2.0 on the line, restart with FRAME_LOSS and
       ACQ_RESTART, one loss counted
     - ``top_reconf_restart``

Running
-------

The tests are listed with their build and plusargs in ``dv/tests.txt`` (``make test``) and ``dv/targets.txt`` (``make targets``).
A build of the reduced top is made with the Verilator options of the unit
tests and the file list ``dv/top/reduced.f`` (``dv/top/full.f`` for the full
build), with top module ``tb_top``. Every test task is called from its own
``initial`` process, which starts when the setup of the plusargs is done and
runs only for the test named by ``+test``. Verilator inlines a task into its
caller, so a single process calling every test would become one C++ function
of over 100,000 lines. Each test then runs as follows, from the build folder.

.. code-block:: text

   ./sim +verilator+rand+reset+2 +verilator+seed+1 <plusargs> \
         +root=<repository> +regs=<repository>/sw/dl_regs.h +outdir=<run dir>

``+model=0`` skips the bit-true model comparison, and the log says so. Where
``dv/model/compare.py`` is missing the test fails.

``scripts/run_tests.py`` runs the rows of ``dv/tests.txt``. The top-level
builds start first, and each top-level row starts once its build is there.
The top-level rows then go longest first by their cycle limit (twice that
when the model replays them). The proofs and the model self-tests start
next, and the unit rows follow by the size of the sources that they
compile, largest first. The builds, unit rows and proofs run at most
``--jobs`` at a time (``JOBS``). A top-level row only runs its built
testbench and the model, so these rows may fill up to ``--run-jobs``
(``RUN_JOBS``, one per core in ``.ci/run``). A row whose expected outcome
is KI-<n> also
carries ``fails="<regex>"``, the failed check that its log must show. It is
counted as a known failure only when its testbench built, the run ended
inside the wall-clock limit, its log shows a ``FAIL`` line that matches the
pattern, and every ``FAIL`` line, ``%Error`` and ``%Fatal`` of its log
matches it, apart from the closing ``$fatal`` of the testbench. Any other outcome fails the row. A known-failure row
without a pattern also fails, which holds for the full-build rows of
``dv/targets.txt`` until their failing checks are recorded.

Coverage
--------

``make coverage`` runs every test of ``dv/tests.txt`` with Verilator line,
branch, toggle and functional coverage, merges the ``coverage.dat`` of every
run and reports the figures per unit with ``scripts/coverage_report.py``. Line
and branch coverage of the RTL must each reach 90 %. The bound checker
modules are left out, as ``dv/coverage/exclusions.txt`` states. The same
file names single lines that no run of the reduced build can reach, such as
the tap-count rounding of dl_mimo, which needs MAX_TAPS above 8. A line rule
that matches no coverage point fails the report. A bin left
empty fails the report unless ``dv/coverage/holes.txt`` gives its reason, with
the row of ``dv/targets.txt`` or the missing test that would hit it.

The functional cover points are the covergroups of ``dv/top/tb_top_cov.sv``,
bound into dl_top, and of ``dv/top/tb_top_cov_stim.svh`` in the testbench.
They take their values from the ports of dl_top, the register writes seen on
the APB port, and the values that the status registers show (STATUS.ACQ_STATE,
ERR_STATUS and the counters), never from the state of a unit. They are listed
in the following table.

.. list-table:: Functional cover points
   :header-rows: 1
   :widths: 22 30 48

   * - Covergroup
     - Sampled
     - Bins
   * - ``cg_settings``
     - at every commit and two cycles after the datapath leaves reset, when
       the configuration holds the shadow set
     - tap count, N_samp, CPR window, step shift, tap count crossed with
       N_samp
   * - ``cg_events``
     - every cycle
     - slip, gearbox shift, centroid shift, abort, discontinuity, FIFO drop,
       ``DP_RESET``, commit, snapshot and its cancellation, frame lock and
       loss, reacquisition, each acquisition state of QPSK in force
   * - ``cg_modes``
     - every cycle in which the equalizer runs
     - format, error mode in force (``err_mode`` when ``err_force`` is set,
       the mode of the acquisition state otherwise), phase estimator, format
       crossed with error mode, estimator per format (Viterbi-Viterbi or
       blind phase search for QPSK, blind phase search for 16QAM and 64QAM),
       a cycle slip counted in each polarization
   * - ``cg_stimulus``
     - every input block of the stream
     - samples per symbol of the stimulus (2.0, between, 2.5, above 2.5),
       carrier offset by sign and class: zero, small (up to half the range),
       at the range edge (0.9 to 1.02 of it), beyond
   * - ``cg_acq_entry``
     - a change of STATUS.ACQ_STATE outside a datapath reset
     - each of the seven states entered
   * - ``cg_acq_restart``
     - a change of STATUS.ACQ_STATE to ACQ_AGC outside a datapath reset,
       which only a restart makes, and a rise of ERR_STATUS.ACQ_TIMEOUT with
       ACQ_AGC held, because a restart in ACQ_AGC leaves the state unchanged
     - timeout in each state other than ACQ_TRACK, restart from ACQ_TRACK
   * - ``cg_traffic``
     - COMMIT_DONE of a commit written and landed in ACQ_TRACK
     - each shadowed register (ACQ_TIME as one group) written with a new
       value since the previous commit
   * - ``cg_status_set``
     - a rise of an ERR_STATUS bit
     - each sticky bit
   * - ``cg_counter_full``
     - a counter reaching 0xFFFF
     - any counter saturated
   * - ``cg_irq``
     - the ``irq`` port and the APB writes
     - ``irq`` raised, dropped by a W1C, dropped by a mask write, kept by a
       second pending bit through a W1C, raised by a mask written over a
       set bit, counters cleared while one is nonzero

The range edge of the carrier offset is 500 MHz at the full-build sample
rate, 0.0434 of the symbol rate at 2.0 and 0.0543 at 2.5 samples per symbol.
A register counts as changed when a write gives it a value other than the
last one written since ``rst_n``, and its first write after ``rst_n`` counts
as a change, because the port does not show the reset values.

A test that fails ends with ``$fatal``, and Verilator then writes no
``coverage.dat``, so a row listed as a known failure adds nothing to the
figures. Bins that only such a row reaches are listed in
``dv/coverage/holes.txt`` with its KI number.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults planted in
the RTL. Each row gives the file and line, the original text, the faulty text
and the test that must fail with it (``unit:<bench>`` or ``top:<test>``).
``make mutants`` runs ``scripts/run_mutants.py`` over the rows with ``ci``
set to ``yes``, which is every row of the table. The script applies each
fault to a copy of the tree, builds the row's test in that copy and runs it.
A row is killed only when its test builds and then fails. A build error, a
wall-clock time-out or a line that no longer matches fails the row.

A row whose test passes is a survivor. It passes only when its resolution
names an eqy configuration in ``dv/mutants/eqy`` and eqy proves the faulty
logic equal to the original, so a failed or undecided proof fails the row.
At most two survivors may be waived with a written reason. A survivor left
after a real effort to kill or prove it stays in the table, is listed in the
known issues and is counted apart. The script ends with the counts of killed,
proved and failed rows.

A row leaves the table only when its fault no longer builds or its line is
gone, and a later draw only adds rows. The comment lines at the head of the
table name every row that left, moved or came back. The following table
summarizes them.

.. list-table:: Mutant rows that left, moved or came back
   :header-rows: 1
   :widths: 20 14 66

   * - Rows
     - Change
     - Reason
   * - M02, M06, M48
     - Left
     - The drawn operator turned a nonblocking assignment into a comparison,
       which does not build.
   * - M55
     - Left
     - The fault swapped the branches of a generate block, which does not
       build.
   * - M89
     - Left
     - The fault changes the adder-tree depth that dl_grad and dl_grad_corr
       check at elaboration, and an elaboration-time ``$error`` now stops
       the simulation builds. ``unit_grad_sing`` killed it while it built.
   * - M20, M26, M38, M39, M44, M58
     - Left
     - Their lines are gone. Each was killed while it ran.
   * - M99 to M104
     - Left
     - They were drawn on the DC leak gear of dl_ingress_dc, which was taken
       back out.
   * - M19, M37
     - Came back
     - Both had survived and been proved equivalent by eqy before their
       lines went. Each came back with its original fault, on the line that
       now does the same job: the sum of the stage-1 squares in dl_err and
       the rounding sum of each LLR bit in dl_demap_llr. The square of a
       rail still fits the narrower word, so M19 is proved again by
       ``m19.eqy``. The 64QAM products of large rails now reach the bit that
       M37 drops, and ``unit_demap`` kills it.
   * - M03, M04, M28, M60
     - Moved
     - Same statements, after lines were added above them.
   * - M16, M27, M45, M60, M89
     - Moved
     - M27 and M89 followed the tree depth function into dl_pkg, and M60 the
       reset of the window sums into dl_cpr_slide. M45 was rewritten with
       the same fault onto the running sum of dl_cpr_slide, which replaced
       the real-rail sum of dl_cpr_window. The text of M16 follows its line
       after the formatter removed the alignment spaces.

M41 and M71 pass their unit testbenches and are proved by eqy. M41 sets the
valid flag of dl_frame_ctl on a void block, so the next block that is not
valid carries ``abort``. The output path passes ``abort`` only after a
released block (Superframe Handling, Release), and a void block is never
valid, so ``out.abort`` does not change. ``m41.eqy`` joins dl_frame_ctl and
dl_frame_path with one step, as dl_top drives ``search.step`` and
``in.step``, and proves the full build. M71 also collects the product at
header symbol 0, whose weight ``w(0)`` is zero (Carrier Recovery, section
2.11), so the header sum does not change. ``m71.eqy`` takes that weight as
the rule of its input, starts both copies from a zero power-up state and
proves the reduced build. Neither the valid flag of dl_frame_ctl nor the
``first_in`` term of the collection mask of dl_foe_da has an effect at the
ports of its unit.

Some rows name a stronger test than the one they were drawn with: M28
(``unit_vote``), M29 (``unit_foe_full``), M86 (``top_frame_relock``), M94
(``unit_eq_full``) and M97 (``unit_ingress_ungated``). M93 to M96 were moved
from ``unit_grad_sing`` to ``unit_eq`` before they first ran, and M19 now
runs on ``unit_err``, the dl_err testbench, which did not exist when it was
drawn.

CI Run Time
-----------

CI runs the targets ``lint``, ``elab``, ``coverage`` and ``mutants`` through
``.ci/run``, lint and elaboration side by side, and aims at half an hour on
an eight-core host, and at most 120 minutes on a two-core host.

Verilator concatenates the generated C++ of a unit build into one output
group per build job, and the wall time of such a build is set by its
largest group. The top-level builds keep their files ungrouped
(``--output-groups 0``), and ``dv/top/coroutines.mk`` compiles every file
that defines a coroutine at ``-O0``, with the precompiled header of the slow
files. The test sequence of the initial block of ``tb_top`` is one
coroutine of over 50,000 lines, which gcc compiles slowly at ``-O1``, and
the rest of the build spreads evenly over the jobs.

Every Verilator build compiles through ccache where it is installed. A
cached mutant build still recompiles the group that holds the changed
module, so the CPU time of a unit row drops while its wall time hardly
changes. The top-level mutant row (M86) builds the whole reduced top-level
testbench, so it starts first with every job of ``make mutants``. The eqy
proof of a surviving row runs in that row's own job, beside the other rows.
The coverage report merges one share of the coverage files per job and
then the shares.

The following table gives the parts that were measured on this tree, on the
shared eight-core host with ``/usr/bin/time``. CPU time is user plus system
time, and the unit rows ran three at a time.

.. list-table:: Measured CI parts
   :header-rows: 1
   :widths: 40 30 10 20

   * - Part
     - Run
     - Wall
     - CPU
   * - Reduced top-level build, coverage on, 2 jobs, empty cache
     - ``make top-build-reduced COVERAGE=1 JOBS=2``
     - 7.7 min
     - 11.2 min
   * - ``top_rate_limit_foe``, coverage on
     - ``scripts/run_tests.py`` on its row
     - 204 s
     - about 200 s
   * - ``unit:frame`` rows M61 to M63, uncached
     - ``scripts/run_mutants.py --only``
     - 18 s
     - 28 s per row
   * - ``unit:frame`` rows M41, M42 and M64 to M67, cached (72 % hits)
     - ``scripts/run_mutants.py --only``
     - 21 s
     - 12 s per row
   * - M41 and M71 with ``m41.eqy`` and ``m71.eqy``, cached
     - ``scripts/run_mutants.py --only M41 M71`` at two jobs
     - 2.5 min
     - 3.1 min
   * - ``unit:cpr`` rows M25, M43 and M45, empty cache
     - ``scripts/run_mutants.py --only``
     - 2.5 min
     - 223 s per row
   * - ``unit:cpr`` rows M60, M79 and M80, cached (67 % hits)
     - ``scripts/run_mutants.py --only``
     - 2.5 min
     - 137 s per row
   * - ``unit:eq`` rows M13, M24 and M46, empty cache
     - ``scripts/run_mutants.py --only``
     - 19 s
     - 24 s per row
   * - ``unit:eq`` rows M50, M57 and M95, cached (67 % hits)
     - ``scripts/run_mutants.py --only``
     - 17 s
     - 17 s per row

With an empty cache the ``unit:frame`` rows took the same CPU time as
without ccache (29 s per row).

The whole ``.ci/run`` of an earlier tree ran once on a clean clone with an empty
HOME and an empty cache, at six jobs on the shared eight-core host beside
other simulation builds. It passed in 33.5 minutes of wall time and 179
minutes of CPU time (10,330 s user and 418 s system, ``/usr/bin/time`` of
the whole run). Lint, elaboration and the instrumented regression took
about 26 minutes and the mutant stage about 7 minutes, with 41 % of the
compiles of the run served by the cache. Before these changes a clean-clone
run took 79 minutes at eight jobs and 365 CPU-minutes. On two cores the
same CPU time would take at least 90 minutes. Neither the two-core time nor
a run on eight dedicated cores has been measured, so the half-hour aim is
not shown to be met.

The mutant unit rows of the reduced build compile their per-cycle code at
``-O0`` (``OPT_FAST_LEVEL``), and the full-build benches and the top-level
row keep ``-O1``. A unit run lasts seconds, so the shorter compile outweighs
the slower simulation. The following table compares one build and run of
each of the three heaviest mutant units, uncached, at two jobs.

.. list-table:: Unit build and run by optimization level
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - CPU at ``-O1``
     - CPU at ``-O0``
     - Simulation at ``-O0``
   * - ``make unit-cpr``
     - 238 s
     - 154 s
     - 18.6 s (1.3 s at ``-O1``)
   * - ``make unit-eq``
     - 30.7 s
     - 25.8 s
     - 1.7 s (0.1 s at ``-O1``)
   * - ``make unit-frame``
     - 28.9 s
     - 21.8 s
     - 1.7 s (0.2 s at ``-O1``)

With ``-O0`` the ``unit:cpr`` rows M25, M43 and M45 took 531 s of CPU
together with an empty cache (668 s at ``-O1`` in the table above), and the
``unit:eq`` rows M13, M24 and M46 took 90 s against 109 s of user time at
``-O1`` run just before them. All six were killed. The host was heavily
loaded during these runs, so their CPU figures vary by some tens of percent
from run to run.

The coverage stage compiles every unit bench once with instrumentation and
shares only the Verilator runtime objects through the cache. The following
table gives the CPU time of the instrumented unit rows that were measured,
each built and run alone with ``make unit-<bench> COVERAGE=1 JOBS=2``
without ccache. The wall times are left out because the builds waited for
a build slot of the shared host.

.. list-table:: Instrumented unit rows
   :header-rows: 1
   :widths: 50 50

   * - Row
     - CPU
   * - ``unit_cpr``
     - 317 s
   * - ``unit_cpr_ungated``
     - 277 s
   * - ``unit_grad_sing``
     - 77 s
   * - ``unit_foe``
     - 60 s
   * - ``unit_eq``
     - 59 s
   * - ``unit_frame``
     - 48 s
   * - ``unit_err_ungated``
     - 43 s
   * - ``unit_err``
     - 40 s
   * - ``unit_csr``
     - 39 s
   * - ``unit_ingress``
     - 30 s
   * - ``unit_interp``
     - 27 s

The three dl_cpr benches (``unit_cpr``, ``unit_cpr_ungated`` and
``unit_cpr_lane``, of about the same size) hold most of the unit CPU time of
the stage. ``unit_cpr_lane``, ``unit_foe_full`` and the other ungated rows
were not measured.

The ungated rows are built with coverage like the gated rows, and their
points are counted. An enable written as ``step || CLOCK_GATING`` is
constant in the gated build, so its ``else`` branch is reached only by the
ungated rows. ``unit_cpr_ungated`` hits 29 such branches and 217 toggle
points that ``unit_cpr`` leaves empty, and ``unit_err_ungated`` 6 branches
and 86 toggle points beyond ``unit_err``. Without instrumentation
``unit_cpr_ungated`` took 197 s of CPU instead of 277 s.

The model replay of ``top_rate_limit_foe`` (150,531 cycles) took 177 s of
CPU before and 171 s after the last model changes, with both runs side by
side on the same input. Most of the remaining time is spent in the models
of dl_ingress, dl_interp, dl_foe and dl_frame. The model output files of
that row and of ``top_fmt_agc_l96`` were identical byte for byte before and
after, and ``make model-pytest`` passes.

Results
-------

The following table gives the results of the last regression of the top-level
tests, on fixed seed 1. A test marked failed has an open case.

.. list-table:: Top-level results
   :header-rows: 1
   :widths: 18 10 72

   * - Test
     - Build
     - Result
   * - env
     - reduced
     - Passed. BER 2.29e-3 against 2.39e-3 on the curve at 6 dB.
   * - regs
     - reduced
     - Passed, 181 checks.
   * - smoke
     - reduced
     - Passed, model match. BER 2.0e-3 at 7 dB (bound 3.9e-3).
   * - backpressure
     - reduced
     - Passed, model match. Drop, abort and discontinuity as specified.
   * - reset_rst
     - reduced
     - Passed, model match on both sides of the reset.
   * - reset_dp
     - reduced
     - Passed, model match.
   * - dr6
     - reduced
     - Passed, model match.
   * - dr7
     - reduced
     - Passed, model match.
   * - reset_rst_mu13
     - reduced
     - Passed at step shift 13, model match on both sides of the reset.
   * - reset_dp_mu13
     - reduced
     - Passed at step shift 13, model match.
   * - dr7_mu13
     - reduced
     - Passed at step shift 13, model match.
   * - dr1
     - reduced
     - Passed, model match. No slip over 60 superframes.
   * - ingress
     - reduced
     - Failed. IQ estimates away from the injected imbalance. AGC, skew,
       timing and BER passed, model match.
   * - foe
     - reduced
     - Passed, model match. FOE_STAT 643 for an offset of 655.4.
   * - latency
     - reduced
     - Passed, 125 to 126 cycles in every mode, model match.
   * - latency_full
     - full
     - Passed, 91 to 92 cycles in every mode.
   * - tracking_reduced
     - reduced
     - Failed. 1.7e-3 at rest, 8.9e-2 and a loss of lock at 100 krad/s,
       which is eight times the full-build rotation per symbol.
   * - tracking_n8, tracking_n16, tracking_n32
     - full
     - Not run on the current RTL at step shift 11. The step shift 10 rows
       of ``make targets`` are given in Tracking Figures.
   * - slip_slow
     - reduced
     - Passed. Eight slips of one symbol in the catch-up, the superframe
       aborted after 168 of its 180 pairs, ten realigning shifts, model match.
   * - slip_fast
     - reduced
     - Passed. No slip and no abort over the same catch-up time, model match.
   * - dr2_shift
     - reduced
     - Passed. Five centroid shifts, BER 2.1e-3, model match.
   * - dr6_wrap
     - reduced
     - Passed. Commit at REL_SEQ 65422 with target 43, done after the wrap,
       no header miss. Model match by hand with the plusargs of
       ``top_dr6_wrap_model``.
   * - dr7_burst
     - reduced
     - Passed. Restart in the catch-up, the superframe aborted after 123 of
       its 180 pairs, model match.
   * - dr8_pilot
     - reduced
     - Passed. Two bank swaps, no header miss, model match.
   * - throughput_reduced
     - reduced
     - Passed. 131072 symbols in 32768 cycles, 4.0000 symbols per clock,
       45 full beats per superframe. Model match by hand with the plusargs
       of ``top_throughput_red_model``.
   * - frame_loss
     - reduced
     - Passed. Loss after four missed headers, interrupt, flags, counters
       and re-lock as specified, BER 1.25e-3, model match (1771 beats), run
       by hand with the plusargs of its row on the instrumented build of
       ``make coverage``. dl_mon restarts in the step after the one in which
       dl_frame found the loss, and the frame-loss bin is hit.
   * - irq_mask
     - reduced
     - Passed, 21 checks, run by hand with the plusargs of its row on the
       instrumented build.
   * - cnt_drop
     - reduced
     - Passed. 313 drops for 20,002 input blocks (312 superframes) in the
       hold, run by hand on the instrumented build.
   * - acq_timeout
     - reduced
     - Passed in the four rows, run by hand on the instrumented build. Four
       restarts from ACQ_TIMING by cycle 700, from ACQ_CMA by 2,160 and from
       ACQ_RDE by 7,160. With a timeout of 1 in ACQ_AGC, CNT_ACQ.RESTART
       reached 0xFFFF at cycle 82,244 and held there. Tracking after the
       restore in each row, for 16QAM after two ACQ_FOE_DA timeouts.
   * - rate, ``top_rate_225_qpsk_neg``
     - reduced
     - Passed. BER 1.14e-3, FOE_STAT -659 for -655.4, run by hand on the
       instrumented build.
   * - smoke, ``top_smoke_taps4``
     - reduced
     - Passed, BER 1.51e-3, model match, run by hand on the instrumented
       build.
   * - rate_limit, ``top_rate_limit_foe_neg``
     - reduced
     - Passed. 22 restarts in 150,158 cycles through the state timeouts,
       run by hand on the instrumented build.
   * - frame_relock
     - reduced
     - Passed on RTL bcf7d46. Lock 518 cycles after the structure change,
       then 4 bit errors in the first four superframes (2,880 bits, at most
       37), no cycle slip, with model match. With mutant M86 applied to a
       copy there is no lock within 4,128 cycles and the row fails on that
       check.
   * - relock
     - reduced
     - Passed in ``top_relock_qpsk`` (+0.02, Eb/N0 15 dB) and
       ``top_relock_qpsk_fo0`` (no offset, 19 dB), and in the second row on
       seeds 2 to 7. Every relock passed ACQ_FRAME to ACQ_TRACK, and the
       first five superframes after each of the three releases had no bit
       error and no cycle slip. Model match. Run by hand with the plusargs
       of the rows. QPSK does not use the release dwell. The full-build rows
       ``top_relock_full_qpsk_pos`` and ``top_relock_full_qpsk_neg`` (``make
       targets``, +/-0.02, Eb/N0 15 dB, ``L`` = 2,048) passed in the same way
       with model match over 1,820 beats, run by hand on a full build of
       the RTL before the six-tap kernel.
       On a full build of this testbench with RTL d075ea8, before the
       settled-frequency release, both rows also delivered five superframes
       after each of the three relocks, each matching a transmitted one,
       with no bit error and no cycle slip. Only their model compare
       failed, because the model follows the present specification.
   * - settle
     - reduced
     - Passed in the seven ``top_settle`` rows on RTL baa0347, with the
       two-window settled-frequency tag and the ACQ_CMA exit on a separated
       decision, with model match, run by hand with the plusargs of the rows. Every
       release came with FOE_STAT 7 to 28 units short of the offset, and no
       superframe after a release carried a bit error. Wall times of the
       rows were 24 to 76 s with the model compare. On the same testbench
       the same rows with ``+model=0`` passed on seeds 1 to 30 at each
       offset with ``+cause=snr``, 1 to 10 at +0.02 with ``lapse`` and 1 to
       15 at each offset with ``dp_reset``. On RTL daf9c6c, before that
       tag, every row but ``top_settle_mix`` failed with model match: the
       release came with FOE_STAT 420 to 920 units short of the offset, and
       the superframes that followed matched no sent one or carried 21 to
       211 of 720 bits wrong. The seeds of the rows are the ones that failed
       in a search on that RTL over 70 seeds per offset with ``snr``, 50 at
       -0.02 and 20 at +0.02 with ``lapse``, and 60 and 20 with
       ``dp_reset``. A DP_RESET at -0.02 failed on no seed after the reset.
       ``top_settle_mix`` takes a real and then a complex kick in every
       ACQ_CMA (bit-true model), and it passed on that RTL, as did every
       other link tried with that mix or near it: after SNR_FLOOR restarts
       at Es/N0 16 and 18 dB, and after lapses and datapath resets at 16, 18
       and 22 dB (offsets 0.0006, 0.003 and 0.02 of the symbol rate, 4 to 12
       seeds each). The wandering loop of a mixed equalizer was therefore
       not reproduced on the reduced build.
   * - release_qam
     - reduced
     - Passed in ``top_release_16qam`` and ``top_release_64qam`` with the
       release dwell of 192 steps of the start-up settings. None of the
       first ten superframes from the first beat had a bit error. Model
       match. With ``+release_dwell=0`` both rows also had no bit error in
       the first ten superframes. The full-build rows
       ``top_release_full_16qam`` and ``top_release_full_64qam`` (``make
       targets``, ``L`` = 2,048) passed in the same way with the dwell of 192
       steps and model match (156,240 and 234,360 bits without an error), run
       by hand on a full build of RTL 04e9b6d, before the six-tap kernel.
   * - release_first
     - reduced
     - Passed in the four rows, model match. ``top_release_first_16qam`` and
       ``top_release_first_64qam`` had no bit error in the first twelve
       superframes. ``top_release_early_16qam`` counted 7, 1, 2 and 1 errors
       in its first four superframes of 1,440 bits (limit 13, settled rate
       1.9e-3), and ``top_release_early_64qam`` 11, 11, 6 and 2 of 2,160 bits
       (limit 22, settled rate 3.4e-3).
   * - release_first, seeds
     - reduced
     - The four rows were run by hand on seeds 1 to 12, once with the
       release dwell of 192 steps and once with ``+release_dwell=0``, which
       leaves ACQ_TIME[6] DWELL at its reset value as the start-up settings
       did before the dwell was added. All 96 runs matched the model. Without
       the dwell the output starts two or three superframes earlier. At the
       links of the ``+clean`` rows these superframes had no bit error on any
       seed. In ``top_release_early_64qam`` the first superframe carried 10.3
       errors on average (at most 18, limits 20 to 24), against 9.2 (at most
       15) with the dwell, and the settled link carries about 7.5. The
       16QAM row gave 4.0 and 3.75 (at most 7, limits 12 to 15). No run
       failed without the dwell. With the dwell only
       ``top_release_first_64qam`` on seed 6 failed, by one bit error in
       superframe 10, because the 64QAM link at Es/N0 30 dB is not free of
       errors (4 single errors in 720 superframes on seeds 1 to 12, 2.6e-6).
       No row of these links fails without the dwell and passes with it, so
       none of them tests the dwell. The six release rows, ``top_relock_qpsk``
       and the two acq rows were also run on seed 1 on this testbench with
       two earlier RTL trees, RTL d075ea8 (before the settled-frequency
       release and the release dwell) and this RTL with dl_ingress before the
       DC restart (b2bfb8a). On both, the ``+clean``, release_qam and relock
       rows had no bit error and the early rows stayed within their limits.
       ``top_acq_64qam`` counted 81 errors on RTL d075ea8 and 61 without the
       DC restart. Model mismatches are expected on these trees, because the
       model follows the present specification.
   * - acq_offset
     - reduced
     - Passed in ``top_acq_coarse_link`` and ``top_acq_coarse_link_est``.
       Coarse load 1,853 for an offset of 1,854.7, first beat at 13,877
       symbols, model match. The second row requires the load within
       6 units, three times the spread that Carrier Recovery, section 2.12
       gives for its link (link noise about 1 unit, equalizer 6 units and
       phase noise 4.5 units per header, over 16 headers). With equal header
       weights the same link loaded 1,847 (-7.7), which fails it.
   * - prune
     - reduced
     - Passed, model match (``top_prune_n4``).
   * - reconf_restart
     - reduced
     - Passed. The slip burst, the foreign sequence and 2.25 samples per
       symbol each restarted the acquisition within 264 cycles, tracking
       again after each, model match (4715 beats). Two superframes after the
       foreign sequence and three after 2.25 samples per symbol fell inside
       the expected loss, and the superframe ahead of each window had at
       most 4 of 720 bits wrong.
   * - reconf_length
     - reduced
     - Passed. With the ACQ_FRAME timeout of 16,384 steps at its reset
       value, the lock lapse restarted the acquisition 16,302 cycles after
       the commit of the length of 320 passed the last stage, with
       FRAME_LOSS, ACQ_RESTART and one loss counted. Tracking again after
       the line's length was committed back, BER 9.3e-4 within 3.9e-3,
       model match.
   * - reset_edges
     - reduced
     - Passed, model match in both segments, with the reset raised half-way
       through the open superframe. reset_dp passed with the same change.
   * - dr14
     - reduced
     - Passed, three reset points (``top_dr14``), model match. The ten
       ``top_dr14_*`` rows of ``make targets`` from ``m198`` to ``m73``,
       ``m23``, ``p27``, ``p77`` and ``p102`` also passed, model match.
   * - dc_steady
     - reduced
     - The nine rows passed, model match. ``top_dc_switch_l96_64qam`` had
       1 bit error in 14,400 bits, and the other rows had none, among them
       ``top_dc_offset_l96_64qam`` (listed as KI-301). Rows of ``make
       test``, run in one list.
   * - dc_lock
     - reduced
     - Run on RTL 5c55591 (seed 1, every beat equal to the model).
       ``top_dc_lock_l256_16qam`` has no bit error in 57,600 bits from the
       first beat and misses the Y IQ gain and phase estimates (-35 for
       -25.3, 60 for 71.0, KI-334), 17 s. ``top_dc_lock_l96_16qam`` counts
       666 errors in 48,240 bits (36 s) and ``top_dc_lock_l96_64qam`` 8,410
       in 72,360 bits (26 s), and both miss the X gain and Y phase estimates
       (KI-301, KI-334). The four ``top_dc_l96_*`` and ``top_dc_l256_*``
       rows of dc_steady passed on the same RTL with no bit error.
   * - dc_lock_full
     - full
     - Run on RTL 5c55591 (seed 1, every beat equal to the model, 19 s
       each). ``top_dc_lock_full_l256_16qam`` has no bit error in 144,000
       bits from the first beat (3,782 on daf9c6c) and
       ``top_dc_lock_full_l256_64qam`` has 1 in 216,000 (26,943 on
       daf9c6c). Both miss the X gain and Y phase estimates (KI-334).
   * - throughput_full
     - full
     - Passed. 1048576 symbols in 32768 cycles, 32.0000 symbols per clock,
       six full beats per superframe, no slip, drop or abort, BER 1.07e-3.
   * - smoke_full
     - full
     - Passed, model match (747 beats, two snapshots). BER 1.5e-3.
   * - backpressure_full
     - full
     - Passed, model match (323 beats).
   * - reset_dp_full
     - full
     - Passed, model match (223 beats).
   * - reset_dp_full_p64
     - full
     - Passed, model match (1519 beats).
   * - dr7_full
     - full
     - Passed, model match (211 beats).
   * - prune_full
     - full
     - 31 rows, every N_samp from 4 to 32, acquisition at every NUM_TAPS
       from 8 to 24. Every row matched the model (4470 beats and nine
       snapshots each), every window and main tap check passed, BER 1.1e-3
       to 1.7e-3 over 7200 bits. 27 rows passed. ``n4_t24``, ``n28``,
       ``n32`` and ``n32_t8`` ran again on the full build of RTL 04e9b6d, before the six-tap kernel, and
       passed, with no cycle slip counted or in the model and a BER of
       1.25e-3 to 1.39e-3. Their ``_s2`` rows on stimulus seed 2 passed.
   * - reconf_eq_full
     - full
     - Passed. 34 commits in tracking, model match (9147 beats, nine
       snapshots), BER 5.6e-4. CNT_ACQ counts the two slips that the model
       makes at cycles 10,824 and 10,825, after the commit that turns the
       guard off. Passed on stimulus seed 2 (``top_reconf_eq_full_s2``).
   * - reconf_ingress_full
     - full
     - Passed. 27 commits in tracking, model match (5418 beats).
   * - reconf_acq_full
     - full
     - Passed. Ten commits in tracking, model match (2397 beats), restart
       by the SNR floor 66 cycles after its commit, no cycle slip, BER
       9.5e-4. Passed on stimulus seed 2 (``top_reconf_acq_full_s2``).
   * - reconf_frame_full
     - full
     - Passed. Three structure changes, model match (1352 beats).
   * - reconf_fmt_full
     - full
     - Passed. No bit error after either change, model match (527 beats).
   * - reset_edges_full, reset_edges_full_p64
     - full
     - ``reset_edges_full`` passed. ``reset_edges_full_p64`` failed the
       abort check only, and passed once the wait for the middle of a
       superframe let a superframe already past it close first (KI-27).
       Access and input beat in the first cycle after each reset, model
       match in both segments of both rows.
   * - fmt_offset_full
     - full
     - Five rows (-16, -1, 0, +1, +16), model match (988 to 994 beats).
       -1 and +1 passed. -16 and +16 failed only the superframe-start
       estimate of the testbench, and passed at 0.0 symbols once it was
       corrected. 0 failed with 2 bit errors in the eighth 64QAM superframe
       at W = 8, which the model makes too (KI-285).

The reconfiguration, reset and format-offset rows of the full build ran
again on the RTL of this release, with the command of each row that
run_tests.py forms, two at a time, in 20 to 173 s each including the model
replay. The full-build rows ran on the current RTL (D = 52) by hand, with the
commands of their ``make targets`` rows and up to three at a time. Each
model-match run took 23 to 60 s including the model replay, the throughput
run 102 s and each tracking point 90 to 210 s on the shared host. The
pruning, reconfiguration and reset_edges rows of the full build ran the same
way, in 49 to 339 s each including the model replay. The prune rows
``n4_t24``, ``n28``, ``n32`` and ``n32_t8`` and the rows
``top_reconf_eq_full`` and ``top_reconf_acq_full`` then ran on the full
build of RTL 04e9b6d, before the six-tap kernel, with the commands of their rows and two at a time, in
18 to 49 s each including the model replay.

``unit_eq_full`` (``make unit-eq_full``) passes its own 8 checks and all
73788 comparisons with the bit-true model. The testbench drives
``ctl.err_mode`` to CMA, the error that the model replays.

Every reduced-build test that runs the bit-true model matches it exactly:
smoke, backpressure, reset_dp, dr6, dr7, dr1, slip_slow, slip_fast,
dr2_shift, dr7_burst and dr8_pilot in ``make test``, and dr6_wrap and
throughput_reduced by hand with the plusargs of their ``make targets`` rows.
The ingress, ingress_link, foe, reset_rst, latency and frame_relock rows
compare with the model in ``make test`` and match it, and tracking does not
run it. The regression runs on Verilator seed 1,
and top_smoke also passes with seeds 2 to 4 (``+verilator+seed+N`` with
``+verilator+rand+reset+2``). The QAM, format-change, rate, frequency,
acquisition, reconfiguration, reset and singularity rows added with the
reference-power grid and the third-release work (Tests) also compare with
the model, and every one of them that fails does so on a check other than the
model comparison.

Tracking Figures
----------------

The tracking rows of ``make targets`` (``top_tracking_n<N>_s<seed>``) run
the tracking test on the full build at step shift 10, Eb/N0 = 7 dB and
2\ :sup:`21` bits per speed, with the stimulus seed 1 to 3. They first ran
on the RTL before the latest ingress and frequency-estimate changes (D = 52)
with the commands of their rows, three at a time, and every point finished. The following table gives the BER at rest and at 100 krad/s and the rise per seed, and the
spread of the rise across the seeds run. The target is a rise of at most
10 % at every N_samp on every seed, and the test's bound on the BER at rest
is 3.86e-3.

.. list-table:: Tracking at 100 krad/s, full build, step shift 10 (``make targets``)
   :header-rows: 1
   :widths: 10 26 26 26 12

   * - N_samp
     - Seed 1: rest / 100 krad/s (rise)
     - Seed 2
     - Seed 3
     - Spread (%)
   * - 8
     - 1.22e-3 / 1.35e-3 (+10.8 %)
     - 1.21e-3 / 1.31e-3 (+8.6 %)
     - 1.38e-3 / 1.41e-3 (+1.7 %)
     - 9.1
   * - 9
     - 1.21e-3 / 1.30e-3 (+7.8 %)
     - 1.20e-3 / 1.28e-3 (+6.7 %)
     - 1.35e-3 / 1.41e-3 (+4.4 %)
     - 3.4
   * - 10
     - 1.21e-3 / 1.31e-3 (+7.9 %)
     - 1.20e-3 / 1.27e-3 (+5.1 %)
     - 1.35e-3 / 1.35e-3 (-0.2 %)
     - 8.2
   * - 11
     - 1.17e-3 / 1.27e-3 (+8.6 %)
     - 1.18e-3 / 1.25e-3 (+6.2 %)
     - 1.31e-3 / 1.35e-3 (+2.9 %)
     - 5.6
   * - 12
     - 1.18e-3 / 1.28e-3 (+8.6 %)
     - 1.17e-3 / 1.26e-3 (+7.7 %)
     - 1.33e-3 / 1.31e-3 (-1.2 %)
     - 9.7
   * - 13
     - 1.15e-3 / 1.27e-3 (+11.2 %)
     - 1.14e-3 / 1.24e-3 (+9.1 %)
     - 1.30e-3 / 1.31e-3 (+0.9 %)
     - 10.3
   * - 14
     - 1.15e-3 / 1.25e-3 (+8.6 %)
     - 1.16e-3 / 1.22e-3 (+5.0 %)
     - 1.29e-3 / 1.27e-3 (-1.0 %)
     - 9.6
   * - 15
     - 1.13e-3 / 1.23e-3 (+8.5 %)
     - 1.15e-3 / 1.20e-3 (+4.5 %)
     - 1.29e-3 / 1.27e-3 (-1.7 %)
     - 10.2
   * - 16
     - 1.14e-3 / 1.24e-3 (+8.1 %)
     - 1.12e-3 / 1.21e-3 (+7.7 %)
     - 1.28e-3 / 1.30e-3 (+1.8 %)
     - 6.3
   * - 17
     - 1.16e-3 / 1.26e-3 (+8.1 %)
     - 1.16e-3 / 1.22e-3 (+5.5 %)
     - 1.27e-3 / 1.26e-3 (-0.1 %)
     - 8.3
   * - 18
     - 1.12e-3 / 1.23e-3 (+9.6 %)
     - 1.12e-3 / 1.21e-3 (+8.2 %)
     - 1.26e-3 / 1.27e-3 (+0.6 %)
     - 9.0
   * - 19
     - 1.13e-3 / 1.25e-3 (+10.0 %)
     - 1.14e-3 / 1.19e-3 (+4.5 %)
     - 1.27e-3 / 1.28e-3 (+0.4 %)
     - 9.6
   * - 20
     - 1.12e-3 / 1.22e-3 (+9.5 %)
     - 1.13e-3 / 1.19e-3 (+5.3 %)
     - 1.24e-3 / 1.24e-3 (-0.2 %)
     - 9.7
   * - 21
     - 1.12e-3 / 1.23e-3 (+10.1 %)
     - 1.14e-3 / 1.20e-3 (+5.1 %)
     - 1.27e-3 / 1.24e-3 (-2.4 %)
     - 12.5
   * - 22
     - 1.11e-3 / 1.23e-3 (+10.5 %)
     - 1.12e-3 / 1.20e-3 (+7.5 %)
     - 1.24e-3 / 1.24e-3 (-0.2 %)
     - 10.7
   * - 23
     - 1.11e-3 / 1.22e-3 (+10.5 %)
     - 1.13e-3 / 1.18e-3 (+4.3 %)
     - 1.26e-3 / 1.24e-3 (-0.9 %)
     - 11.4
   * - 24
     - 1.11e-3 / 1.21e-3 (+9.2 %)
     - 1.11e-3 / 1.19e-3 (+7.2 %)
     - 1.25e-3 / 1.24e-3 (-0.5 %)
     - 9.7
   * - 25
     - 1.09e-3 / 1.20e-3 (+10.0 %)
     - 1.10e-3 / 1.18e-3 (+7.0 %)
     - 1.25e-3 / 1.25e-3 (-0.3 %)
     - 10.2
   * - 26
     - 1.10e-3 / 1.20e-3 (+9.3 %)
     - 1.11e-3 / 1.17e-3 (+5.1 %)
     - 1.23e-3 / 1.23e-3 (-0.2 %)
     - 9.5
   * - 27
     - 1.10e-3 / 1.21e-3 (+10.0 %)
     - 1.12e-3 / 1.19e-3 (+6.6 %)
     - 1.23e-3 / 1.24e-3 (+0.8 %)
     - 9.2
   * - 28
     - 1.10e-3 / 1.21e-3 (+9.6 %)
     - 1.10e-3 / 1.18e-3 (+7.4 %)
     - 1.24e-3 / 1.22e-3 (-1.6 %)
     - 11.2
   * - 29
     - 1.10e-3 / 1.21e-3 (+9.9 %)
     - 1.11e-3 / 1.17e-3 (+5.5 %)
     - 1.24e-3 / 1.22e-3 (-1.3 %)
     - 11.1
   * - 30
     - 1.09e-3 / 1.20e-3 (+10.0 %)
     - 1.10e-3 / 1.17e-3 (+6.3 %)
     - 1.23e-3 / 1.23e-3 (-0.4 %)
     - 10.4
   * - 31
     - 1.09e-3 / 1.20e-3 (+10.2 %)
     - 1.10e-3 / 1.17e-3 (+6.7 %)
     - 1.23e-3 / 1.22e-3 (-0.3 %)
     - 10.6
   * - 32
     - 1.09e-3 / 1.19e-3 (+9.7 %)
     - 1.11e-3 / 1.17e-3 (+5.6 %)
     - 1.23e-3 / 1.22e-3 (-0.8 %)
     - 10.4

Every point meets the bound at rest, with 1.09e-3 to 1.38e-3 at rest and
1.17e-3 to 1.41e-3 at 100 krad/s. The rise is -2.4 % to +11.2 % over the
75 points, and nine of them exceed the target (N_samp 8, 13, 19, 21, 22,
23, 27, 30, 31 on seed 1). The points of one seed share their data and
noise, so the rise depends mostly on the seed. Across the seeds of one
N_samp it spreads by up to 12.5 points, and on seed 1 it lies between
+7.8 % and +11.2 % at every N_samp.

The 75 rows were run again on the current RTL with the same commands, on the
shared full build, three at a time. The following table gives them in the
same form.

.. list-table:: Tracking at 100 krad/s, full build, step shift 10, current RTL (``make targets``)
   :header-rows: 1
   :widths: 10 26 26 26 12

   * - N_samp
     - Seed 1: rest / 100 krad/s (rise)
     - Seed 2
     - Seed 3
     - Spread (%)
   * - 8
     - 1.21e-3 / 1.30e-3 (+7.9 %)
     - 1.18e-3 / 1.26e-3 (+7.2 %)
     - 1.32e-3 / 1.25e-3 (-4.8 %)
     - 12.7
   * - 9
     - 1.19e-3 / 1.25e-3 (+5.2 %)
     - 1.15e-3 / 1.26e-3 (+8.7 %)
     - 1.28e-3 / 1.27e-3 (-0.9 %)
     - 9.7
   * - 10
     - 1.21e-3 / 1.25e-3 (+3.0 %)
     - 1.17e-3 / 1.25e-3 (+6.6 %)
     - 1.30e-3 / 1.23e-3 (-5.4 %)
     - 12.0
   * - 11
     - 1.15e-3 / 1.23e-3 (+7.1 %)
     - 1.13e-3 / 1.23e-3 (+8.5 %)
     - 1.25e-3 / 1.21e-3 (-3.4 %)
     - 11.9
   * - 12
     - 1.17e-3 / 1.22e-3 (+4.3 %)
     - 1.11e-3 / 1.23e-3 (+10.8 %)
     - 1.27e-3 / 1.19e-3 (-6.3 %)
     - 17.2
   * - 13
     - 1.14e-3 / 1.21e-3 (+6.7 %)
     - 1.11e-3 / 1.26e-3 (+13.0 %)
     - 1.25e-3 / 1.18e-3 (-5.8 %)
     - 18.8
   * - 14
     - 1.15e-3 / 1.20e-3 (+4.0 %)
     - 1.13e-3 / 1.23e-3 (+8.7 %)
     - 1.23e-3 / 1.18e-3 (-3.5 %)
     - 12.2
   * - 15
     - 1.16e-3 / 1.18e-3 (+2.3 %)
     - 1.09e-3 / 1.19e-3 (+9.5 %)
     - 1.23e-3 / 1.18e-3 (-4.2 %)
     - 13.7
   * - 16
     - 1.13e-3 / 1.19e-3 (+6.0 %)
     - 1.10e-3 / 1.18e-3 (+7.1 %)
     - 1.24e-3 / 1.17e-3 (-6.0 %)
     - 13.2
   * - 17
     - 1.14e-3 / 1.23e-3 (+7.8 %)
     - 1.10e-3 / 1.20e-3 (+9.2 %)
     - 1.21e-3 / 1.18e-3 (-2.4 %)
     - 11.7
   * - 18
     - 1.12e-3 / 1.19e-3 (+5.9 %)
     - 1.11e-3 / 1.17e-3 (+6.1 %)
     - 1.25e-3 / 1.17e-3 (-6.6 %)
     - 12.8
   * - 19
     - 1.12e-3 / 1.19e-3 (+6.6 %)
     - 1.09e-3 / 1.19e-3 (+8.4 %)
     - 1.26e-3 / 1.18e-3 (-6.6 %)
     - 15.0
   * - 20
     - 1.12e-3 / 1.18e-3 (+5.4 %)
     - 1.11e-3 / 1.16e-3 (+4.1 %)
     - 1.20e-3 / 1.14e-3 (-5.3 %)
     - 10.7
   * - 21
     - 1.13e-3 / 1.21e-3 (+7.4 %)
     - 1.10e-3 / 1.15e-3 (+5.2 %)
     - 1.23e-3 / 1.15e-3 (-6.7 %)
     - 14.0
   * - 22
     - 1.11e-3 / 1.19e-3 (+7.3 %)
     - 1.08e-3 / 1.16e-3 (+7.1 %)
     - 1.18e-3 / 1.15e-3 (-2.1 %)
     - 9.4
   * - 23
     - 1.11e-3 / 1.18e-3 (+5.8 %)
     - 1.08e-3 / 1.18e-3 (+8.7 %)
     - 1.19e-3 / 1.14e-3 (-4.5 %)
     - 13.3
   * - 24
     - 1.10e-3 / 1.19e-3 (+8.2 %)
     - 1.08e-3 / 1.18e-3 (+9.3 %)
     - 1.20e-3 / 1.15e-3 (-4.9 %)
     - 14.2
   * - 25
     - 1.09e-3 / 1.17e-3 (+7.3 %)
     - 1.08e-3 / 1.15e-3 (+6.7 %)
     - 1.20e-3 / 1.14e-3 (-4.8 %)
     - 12.1
   * - 26
     - 1.10e-3 / 1.17e-3 (+5.8 %)
     - 1.08e-3 / 1.14e-3 (+6.1 %)
     - 1.19e-3 / 1.13e-3 (-5.3 %)
     - 11.5
   * - 27
     - 1.10e-3 / 1.16e-3 (+5.3 %)
     - 1.09e-3 / 1.16e-3 (+6.8 %)
     - 1.21e-3 / 1.14e-3 (-6.2 %)
     - 12.9
   * - 28
     - 1.10e-3 / 1.16e-3 (+5.5 %)
     - 1.08e-3 / 1.15e-3 (+6.5 %)
     - 1.19e-3 / 1.13e-3 (-4.5 %)
     - 11.0
   * - 29
     - 1.11e-3 / 1.18e-3 (+5.5 %)
     - 1.08e-3 / 1.14e-3 (+5.4 %)
     - 1.19e-3 / 1.12e-3 (-6.0 %)
     - 11.6
   * - 30
     - 1.10e-3 / 1.18e-3 (+6.8 %)
     - 1.07e-3 / 1.15e-3 (+7.1 %)
     - 1.19e-3 / 1.11e-3 (-6.7 %)
     - 13.8
   * - 31
     - 1.10e-3 / 1.16e-3 (+5.4 %)
     - 1.07e-3 / 1.14e-3 (+6.8 %)
     - 1.19e-3 / 1.12e-3 (-5.6 %)
     - 12.3
   * - 32
     - 1.09e-3 / 1.16e-3 (+7.0 %)
     - 1.08e-3 / 1.15e-3 (+6.5 %)
     - 1.18e-3 / 1.12e-3 (-5.6 %)
     - 12.6

On the current RTL every point meets the bound at rest, with 1.07e-3 to
1.32e-3 at rest and 1.11e-3 to 1.30e-3 at 100 krad/s. The rise is -6.7 % to
+13.0 % over the 75 points, with a mean of +2.9 %, and two of them exceed
the target (N_samp 12 and 13 on seed 2, +10.8 % and +13.0 %). The mean rise
of the seeds is +6.0 %, +7.6 % and -5.0 % on seeds 1, 2 and 3. The ingress
and frequency-estimate changes altered the stream of every seed, and with it
the seed whose rows lie close to the target.

The two rows above the target, ``top_tracking_n12_s2`` and
``top_tracking_n13_s2``, ran again on the full build of RTL 04e9b6d, before the six-tap kernel,
which adds the carried SNR floor of dl_mon, with the commands of their rows (48 and
55 s). Their rise is +9.7 % (1.12e-3 at rest, 1.23e-3 at 100 krad/s) and
+8.9 % (1.13e-3 and 1.24e-3), and both pass. With 2,380 and 2,611 errors
the ratio of N_samp 12 carries a count noise of about 3 %, so that point
still lies within the noise of the target. The other 73 rows have not been
run on that RTL or on this one.

Sources of the Tracking Rise
----------------------------

The rise was split into its sources with the bit-true equalizer loop of
``dv/unit/eq/check.py``, run by ``make track-study``
(``dv/unit/eq/track_ber.py``). The loop is that of the Equalizer
specification, sections 4 to 6, with an ideal carrier path (θ = 0). It runs
QPSK with the transmit pulse of the testbench (root-raised cosine, roll-off
0.25, two samples per symbol) at Eb/N0 = 7 dB, 8 taps and the input at
64 LSB RMS. Each point runs 40,000 blocks twice on the same data and noise,
once at rest and once with a rotation of 100 krad/s about S3 from block
3,000, and scores 4.6e6 bits per speed from block 4,000. The bits are
decided after a complex gain fit per 32 blocks, which stands in for carrier
recovery. Besides the rise of the bit count, the table gives the rise of the
Gaussian BER of the measured MSE, which does not carry the count noise of
about 2 % of the bit-count ratio. Unless stated, a point uses D = 52, step
shift 10, N_samp = 8, the NORM table and seed 1.

.. list-table:: Equalizer loop at 100 krad/s (``make track-study``)
   :header-rows: 1
   :widths: 30 16 16 19 19

   * - Point
     - BER at rest
     - BER at 100 krad/s
     - Rise (%)
     - Rise from MSE (%)
   * - Seeds 1 to 5
     - 0.97e-3 to 1.00e-3
     - 1.02e-3 to 1.04e-3
     - +2.0 to +5.8, mean +4.6
     - +3.8 to +4.6, mean +4.3
   * - D = 36
     - 0.96e-3
     - 1.00e-3
     - +3.6
     - +4.1
   * - D = 26
     - 0.96e-3
     - 0.99e-3
     - +3.0
     - +4.1
   * - D = 8, seeds 1 to 3
     - 0.94e-3
     - 0.98e-3 to 0.99e-3
     - +3.8, +5.5, +5.0
     - +4.2, +4.7, +4.7
   * - D = 68
     - 1.75e-3
     - 1.73e-3
     - -1.1
     - +1.5
   * - Step shift 11, seeds 1 to 3
     - 0.90e-3 to 0.92e-3
     - 1.07e-3 to 1.09e-3
     - +17.2, +20.5, +20.0
     - +19.4, +20.4, +20.4
   * - Step shift 9
     - 0.34 (unstable)
     - 0.32
     - none
     - none
   * - D = 26, step shift 9, seeds 1 to 3
     - 1.13e-3 to 1.15e-3
     - 1.14e-3 to 1.16e-3
     - +2.4, +0.6, +0.1
     - +1.3, +1.3, +1.0
   * - D = 20, step shift 9
     - 1.09e-3
     - 1.09e-3
     - -0.4
     - +0.9
   * - Exact division by N_samp
     - 1.01e-3
     - 1.02e-3
     - +1.1
     - +4.2
   * - N_samp = 13, NORM table and exact division
     - 0.96e-3, 0.96e-3
     - 0.96e-3, 0.96e-3
     - -0.7, -0.6
     - +4.1, +4.1
   * - N_samp = 16
     - 0.93e-3
     - 0.94e-3
     - +1.1
     - +4.2
   * - N_samp = 32, seeds 1 to 3
     - 0.88e-3 to 0.91e-3
     - 0.91e-3 to 0.93e-3
     - -0.6, +5.9, +4.6
     - +4.4, +4.7, +4.8
   * - Division by S, seeds 1 and 2
     - 0.90e-3, 0.88e-3
     - 1.69e-3, 1.73e-3
     - +88, +96
     - +105, +108
   * - Division by S, N_samp = 32
     - 0.91e-3
     - 0.91e-3
     - -0.5
     - +4.4
   * - Velocity term, shift 9, seeds 1 to 3
     - 1.06e-3 to 1.08e-3
     - 1.07e-3
     - -1.7, +0.8, +0.7
     - +0.6, +0.3, +0.6
   * - Velocity term, shift 9, N_samp = 32
     - 0.95e-3
     - 0.91e-3
     - -4.1
     - +0.1
   * - Velocity term, shifts 8, 10 and 11
     - 1.21e-3, 1.09e-3, 1.31e-3
     - 1.19e-3, 1.06e-3, 1.32e-3
     - -1.3, -2.7, +0.8
     - +1.2, +0.4, +3.5

At the point of the target rows the loop rises by +4.3 % from the MSE and
+4.6 % by bit count, averaged over five seeds. All of it is the lag of the
first-order loop behind the rotation (Equalizer, section 7), which adds
0.8 % to the MSE. The three candidates share it as follows:

* Step shift. It sets the loop gain k and with it the whole rise, because
  the lag is rate/k. Step shift 11 doubles the lag and gives about +20 %.
  Step shift 9 would halve it but is unstable at D = 52.
* Update delay. At a given step shift it has no share. From D = 8 to
  D = 52 the rise from the MSE stays between +4.1 % and +4.7 %, because the
  lag of a first-order loop does not depend on its delay. A shorter D only
  lowers the BER at rest and at speed alike, by 4 % to 6 % at D = 8. D acts
  on the rise through the stability limit alone, which keeps the step shift
  at 10 or above while D is more than about 30. With D = 26 or 20, step shift 9
  gives about +1 %, but its gradient noise raises the BER at rest by 9 % to
  17 %, so the BER at 100 krad/s (1.09e-3 to 1.16e-3) is higher than with
  step shift 10 at D = 52.
* Gradient normalization. It has no share. The NORM table and an exact
  division by N_samp give the same figures, and the rise is the same at
  every N_samp because the gradient is a mean. A division by S instead
  would lower k by S/N_samp and give about +90 % at N_samp = 8.

A velocity term, which turns the loop into a second-order one and is not
part of the design, removes the lag. At shift 9 it also raises the BER at
rest by 4 % to 9 %, so it lowers the ratio while the BER under rotation
stays equal or rises. No RTL change follows from the study.

The full build rises by +5.3 % on average over the 75 points on the earlier
RTL (+9.5 %, +6.3 % and 0.0 % on seeds 1, 2 and 3) and by +2.9 % on the
current RTL (Tracking Figures), close to the loop figure. The loop study
leaves out carrier and timing recovery and the other impairments of the
channel. A point of 2\ :sup:`21` bits counts about 2,500
errors per speed, so its ratio carries a count noise of about 2.8 % (one
standard deviation), shared by the points of one seed.

Tracking Runs by Hand
---------------------

The runs of the following table were made on the full build of the current
RTL with the commands of their rows, up to three at a time. With
``+speed=0.0`` the second window of the test also runs at rest, which
measures the part of the rise that comes from the stream alone. The rows
``top_tracking_long_n<N>_s<seed>`` of ``make targets`` repeat the nine
points that missed on seed 1 on the earlier RTL and the two that miss on
seed 2 on the current RTL with 2\ :sup:`23` bits per speed, which lowers
the count noise of the ratio to about 1.4 %. They measure the same target more
precisely and do not replace the rows of Tracking Figures.

.. list-table:: Tracking runs by hand, full build, step shift 10
   :header-rows: 1
   :widths: 34 22 22 22

   * - Run
     - BER, first window
     - BER, second window
     - Rise (%)
   * - ``top_tracking_n13_s1``, ``+speed=0.0``
     - 1.138e-3
     - 1.214e-3
     - +6.7
   * - ``top_tracking_n8_s1``, ``+speed=0.0``
     - 1.209e-3
     - 1.315e-3
     - +8.8
   * - ``top_tracking_n13_s3``, ``+speed=0.0``
     - 1.252e-3
     - 1.220e-3
     - -2.5
   * - ``top_tracking_long_n8_s1``
     - 1.262e-3
     - 1.278e-3
     - +1.3
   * - ``top_tracking_long_n13_s1``
     - 1.179e-3
     - 1.171e-3
     - -0.6
   * - ``top_tracking_long_n19_s1``
     - 1.138e-3
     - 1.158e-3
     - +1.8
   * - ``top_tracking_long_n21_s1``
     - 1.147e-3
     - 1.134e-3
     - -1.1
   * - ``top_tracking_long_n22_s1``
     - 1.129e-3
     - 1.128e-3
     - -0.1
   * - ``top_tracking_long_n23_s1``
     - 1.135e-3
     - 1.133e-3
     - -0.2
   * - ``top_tracking_long_n27_s1``
     - 1.115e-3
     - 1.123e-3
     - +0.7
   * - ``top_tracking_long_n30_s1``
     - 1.115e-3
     - 1.120e-3
     - +0.4
   * - ``top_tracking_long_n31_s1``
     - 1.116e-3
     - 1.114e-3
     - -0.2
   * - ``top_tracking_long_n12_s2``
     - 1.179e-3
     - 1.227e-3
     - +4.0
   * - ``top_tracking_long_n13_s2``
     - 1.172e-3
     - 1.199e-3
     - +2.3

On seed 1 the second window counts 6.7 % and 8.8 % more errors than the
first without any rotation, as many as the rows of the same N_samp add with
it (+6.7 % and +7.9 %, Tracking Figures). On seed 3 it counts 2.5 % fewer,
where the row with rotation gives -5.8 %. The row of N_samp 13 on seed 1
and its run at rest give the same count (2,574 errors), although their
input differs from the start of the rotation on. The nine rows of seed 1
that missed on the earlier RTL pass on the current RTL with a rise of
+5.3 % to +7.9 %.

The nine long rows of seed 1 rise by -1.1 % to +1.8 % and the two of
seed 2 by +4.0 % and +2.3 %, and all of them pass. Over 2\ :sup:`23` bits
both seeds therefore rise by much less than their 2\ :sup:`21`-bit rows
show. Seed 1 also rises by less than the loop figure of about +4.5 %, and
the cause of that difference was not measured. The misses of the
2\ :sup:`21`-bit rows come mostly from the stream of their seed, and the
rotation adds a few percent.

Rate and Acquisition Figures
----------------------------

The rate, frequency, latency, range-limit and acquisition rows of ``make
targets`` ran on the full build of the current RTL, each with the command of
its row and up to three at a time. A row took 20 s to 5 minutes, except
``top_rate_limit_foe_full`` and ``top_rate_237_16qam_full``, which run
150,000 cycles or more without tracking and took 20 and 37 minutes for the
model replay of their input. On the full build of RTL 04e9b6d, before the six-tap kernel,
``top_rate_237_16qam_full`` took 9 minutes including the model replay.

The rows with ``+startup`` apply the start-up sequence of the Monitor
specification (Start-up Settings), and all of them but
``top_rate_latency_250_16qam_full`` run the superframe of the register
defaults (``L`` = 2,048, ``Lb`` = 64). The other rows run the shorter
superframe of the testbench default. The settings that ``+startup`` writes
are given in the following table. The acquisition rows of 16QAM and 64QAM
also commit INGRESS.DC_SHIFT 14 once ERR_STATUS.TRACK is set.

.. list-table:: Start-up settings applied by ``+startup``
   :header-rows: 1
   :widths: 40 30 30

   * - Register, field
     - QPSK
     - 16QAM, 64QAM
   * - ACQ_TIME[0] to ACQ_TIME[5] DWELL
     - 64, 256, 1024, 256, 0, 64
     - 64, 256, 1024, 256, 0, 64
   * - ACQ_TIME[0] to ACQ_TIME[5] TIMEOUT
     - 1024, 2048, 0, 2048, 4096, 2048
     - 1024, 2048, 0, 2048, 4096, 2048
   * - ACQ_LOCK RDE_WINDOW
     - 8
     - 8
   * - TED_LOOP KP_SHIFT, KI_SHIFT
     - 8, 14
     - 8, 14
   * - FOE_LOOP KP_SHIFT, KI_SHIFT
     - 10, 18
     - 12, 18
   * - FOE_LOOP HDR_AVG
     - 0
     - 3 at ``L`` = 2,048, 4 at ``L`` of at most 1,024
   * - ACQ_TIME[6] DWELL (release dwell), unless ``+release_dwell`` is given
     - reset value (0)
     - 192

The acquisition target is frame lock and the first accepted beat within
131,072 symbols of the end of reset, with 500 MHz of carrier offset at 2.5
samples per symbol (0.0543 of the symbol rate). The acq test counts symbols
at the input, from the first sample after the datapath reset that starts the
stream to the ADC sample of the block on the input in the cycle of the event.
Its BER is counted from the first beat over the eight superframes after
tracking. The results are given in the following table. The clock is
-50 ppm without gaps unless the row runs the mission corner, and every beat
of every row equals the bit-true model. The QPSK rows were run on the RTL
before the six-tap kernel, on a full build that also holds the header
weights of the coarse estimate, which QPSK does not use. ACQ_FRAME of QPSK
waits for the settled-frequency tag, which sets most of the time between
frame lock and the first beat. The 16QAM and 64QAM rows give the figures of
the RTL before the output release and have not been run since.

.. list-table:: Acquisition, full build, 2.5 samples per symbol, start-up settings (``make targets``)
   :header-rows: 1
   :widths: 28 10 12 12 12 8 18

   * - Row
     - Offset
     - Clock, gaps
     - Frame lock (symbols)
     - First beat (symbols)
     - Restarts
     - BER (bound)
   * - ``top_acq_full_qpsk``
     - +0.0543
     - -50 ppm
     - 69,168
     - 72,496
     - 0
     - 1.46e-3 (3.86e-3)
   * - ``top_acq_irq_full_qpsk``
     - -0.0543
     - -50 ppm
     - 52,580
     - 66,352
     - 0
     - 1.39e-3 (3.86e-3)
   * - ``top_acq_full_16qam``
     - +0.0543
     - -50 ppm
     - 77,001
     - 357,153
     - 2
     - 2.30e-3 (4.39e-3)
   * - ``top_acq_irq_full_16qam``
     - -0.0543
     - -50 ppm
     - 60,874
     - 95,022
     - 0
     - 2.15e-3 (4.39e-3)
   * - ``top_acq_full_64qam``
     - +0.0543
     - -50 ppm
     - 77,001
     - 113,454
     - 0
     - 2.94e-3 (3.92e-3)
   * - ``top_acq_irq_full_64qam``
     - -0.0543
     - -50 ppm
     - 60,874
     - 84,783
     - 0
     - 3.25e-3 (3.92e-3)
   * - ``top_acq_corner_full_qpsk_pos``
     - +0.0543
     - +100 ppm, random
     - 50,514
     - 62,189
     - 0
     - 1.65e-3 (3.86e-3)
   * - ``top_acq_corner_full_qpsk_neg``
     - -0.0543
     - -100 ppm, random
     - 54,574
     - 64,301
     - 0
     - 1.18e-3 (3.86e-3)
   * - ``top_acq_corner_full_64qam_pos``
     - +0.0543
     - -100 ppm, random
     - 77,099
     - 111,374
     - 0
     - 3.04e-3 (3.92e-3)
   * - ``top_acq_corner_full_64qam_neg``
     - -0.0543
     - +100 ppm, random
     - 58,681
     - 95,011
     - 0
     - 3.14e-3 (3.92e-3)

The target is met in every row but ``top_acq_full_16qam``, where two
attempts end in the ACQ_FOE_DA timeout before the third tracks (KI-100).
The rows run on stimulus seed 1. By hand on seeds 2 to 4, without the model
compare, 16QAM missed the target at both signs on seed 3 after one restart,
while 64QAM at both signs on seeds 2 and 3 and QPSK at +0.0543 on seed 2
and at -0.0543 on seed 3 met it (KI-100).
The rows with ``irq`` also check the lock interrupt, CNT_LOCK, CNT_ACQ and
CNT_HDR against the state path, and pass those checks.

The acquisition rows at an even polarization mix run the acq test on the
reduced build (``make test``) with the real rotation by π/4 (``+pol_angle``)
and with the mix [1, j; j, 1]/√2 (``+pol_phase`` of π/2), the start-up
settings and 2.5 samples per symbol. In each of them the separation test of
ACQ_CMA finds the outputs mixed and requests at least one kick. Their
results on this RTL, from a run of the top-level rows of ``dv/tests.txt``
three at a time, are given in the following table, with the first beat of
the RTL without the separation test in the last column. Every beat equals
the bit-true model.

.. list-table:: Acquisition at an even polarization mix, reduced build (``make test``)
   :header-rows: 1
   :widths: 22 14 9 12 9 18 16

   * - Row
     - Jones matrix
     - Offset
     - First beat (symbols)
     - Restarts
     - Result
     - Without the test
   * - ``top_acq_pol45_16qam``
     - rotation π/4
     - +0.0543
     - 13,350
     - 0
     - Passed, BER 2.26e-3
     - no beat by 192,000
   * - ``top_acq_pol45_64qam``
     - rotation π/4
     - -0.0543
     - 13,094
     - 0
     - Passed, BER 3.01e-3 (KI-330)
     - no beat by 192,000
   * - ``top_acq_polj_16qam``
     - [1, j; j, 1]/√2
     - -0.0543
     - 29,480
     - 1
     - Passed, BER 2.69e-3
     - 171,559
   * - ``top_acq_polj_64qam``
     - [1, j; j, 1]/√2
     - +0.0543
     - 13,350
     - 0
     - Passed, BER 3.76e-3 (KI-330)
     - 38,696

The BER bound of the 16QAM rows is 4.39e-3 and that of the 64QAM rows
3.92e-3. ``top_acq_pol42_16qam`` runs the same test in 16QAM at +0.0543
with a real rotation 0.05 rad short of π/4, which is inside the range that
the separation test takes for a mix. It passes with the first beat at 13,350
symbols, no restart and a BER of 1.91e-3, against 13,606 symbols without the
test. The 33 other acquisition, singularity, equalizer, frequency, reset and
monitor rows of the reduced build see no kick, and their beats and tap
snapshots are identical to those of the RTL without the test.

The full-build rows at a rotation by π/4 (``top_acq_pol45_full_*``) run the
acq test at the mission corner, with the sample clock 100 ppm off and random
front-end gaps, at the Eb/N0 of the other acquisition rows. The rows
``top_acq_pol45_esn0_full_*`` repeat them at Es/N0 14 dB (QPSK), 20 dB
(16QAM) and 26 dB (64QAM), given to the testbench as Eb/N0 per
polarization. The singularity guard stays at its reset setting (SING.EN 0).
The rows ran on the full build of this RTL with the command of their row, up
to three at a time, and each took 20 to 46 s. Their results are given in the
following table. Every beat of every row equals the bit-true model, and no
row restarts.

.. list-table:: Acquisition at a rotation by π/4, full build (``make targets``)
   :header-rows: 1
   :widths: 30 14 9 11 11 15 10

   * - Row
     - Format, Eb/N0
     - Offset
     - Frame lock (symbols)
     - First beat (symbols)
     - BER (bound)
     - Result
   * - ``top_acq_pol45_full_qpsk_pos``
     - QPSK, 7 dB
     - +0.0543
     - 50,514
     - 62,189
     - 1.46e-3 (3.86e-3)
     - Passed
   * - ``top_acq_pol45_full_qpsk_neg``
     - QPSK, 7 dB
     - -0.0543
     - 54,574
     - 62,202
     - 1.38e-3 (3.86e-3)
     - Passed
   * - ``top_acq_pol45_full_16qam_pos``
     - 16QAM, 10.5 dB
     - +0.0543
     - 58,681
     - 88,866
     - 2.70e-3 (4.39e-3)
     - Passed
   * - ``top_acq_pol45_full_16qam_neg``
     - 16QAM, 10.5 dB
     - -0.0543
     - 62,739
     - 103,209
     - 2.18e-3 (4.39e-3)
     - Passed
   * - ``top_acq_pol45_full_64qam_pos``
     - 64QAM, 14.8 dB
     - +0.0543
     - 77,099
     - 103,209
     - 3.35e-3 (3.92e-3)
     - Passed
   * - ``top_acq_pol45_full_64qam_neg``
     - 64QAM, 14.8 dB
     - -0.0543
     - 58,681
     - 86,818
     - 3.52e-3 (3.92e-3)
     - Passed
   * - ``top_acq_pol45_esn0_full_qpsk_pos``
     - QPSK, 10.99 dB
     - +0.0543
     - 50,514
     - 64,288
     - 0 (1.24e-5)
     - Passed
   * - ``top_acq_pol45_esn0_full_qpsk_neg``
     - QPSK, 10.99 dB
     - -0.0543
     - 54,574
     - 64,301
     - 0 (1.24e-5)
     - Passed
   * - ``top_acq_pol45_esn0_full_16qam_pos``
     - 16QAM, 13.98 dB
     - +0.0543
     - 58,681
     - 90,915
     - 1.60e-5 (6.29e-5)
     - Passed
   * - ``top_acq_pol45_esn0_full_16qam_neg``
     - 16QAM, 13.98 dB
     - -0.0543
     - 62,739
     - 92,970
     - 2.84e-5 (6.29e-5)
     - Passed
   * - ``top_acq_pol45_esn0_full_64qam_pos``
     - 64QAM, 18.22 dB
     - +0.0543
     - 77,099
     - 103,209
     - 1.39e-4 (7.24e-5)
     - Failed on the BER (KI-330)
   * - ``top_acq_pol45_esn0_full_64qam_neg``
     - 64QAM, 18.22 dB
     - -0.0543
     - 58,681
     - 86,818
     - 1.60e-4 (7.24e-5)
     - Failed on the BER (KI-330)

Every row meets the acquisition target of 131,072 symbols. In each of them
the window of the separation test that closes at step 512 of ACQ_CMA finds
the outputs mixed, a real kick follows in step 515, and the window closing at
step 768 finds them separated. The kicks were read by hand from the bit-true
model replayed on the recorded input of each row. The two 64QAM rows at 26 dB miss
the BER bound with 26 and 30 errors in 187,488 bits, spread over all eight
superframes. Run by hand at the default rotation of 0.3 rad, without the
model compare, the same two rows give 17 and 24 errors, so they miss the
bound without the even mix as well (KI-330).

By hand on stimulus seeds 2 and 3 (``+seed``), with the model compare, all
twelve rows met the target again with no restart and every beat equal to the
model. The first beat came at 62,214 to 66,349 symbols in QPSK, 90,889 to
113,448 in 16QAM and 86,793 to 115,496 in 64QAM. Only the 64QAM runs at
26 dB missed the BER bound, with 17 to 27 errors.

The rate and frequency rows run the rate test, whose BER is counted over 30
superframes from the tenth after tracking. The ``top_kernel_*`` rows count at
least 48 superframes of 64QAM at Es/N0 30 dB without gaps (1,124,928 bits),
and their bound is the AWGN BER 0.5 dB below the line (the penalty target),
which allows no error at that Es/N0. The results are given in the following
table. The six 64QAM rows at 2.0 samples per symbol were measured on this
RTL, and the other rows with the six-tap kernel on the RTL before the DC
restart, the weighted header estimate and the settled-frequency release.
Every row that reaches tracking matches the bit-true model on every beat and
both tap snapshots.

.. list-table:: Rate and frequency range, full build (``make targets``)
   :header-rows: 1
   :widths: 30 8 8 14 10 14 16

   * - Row
     - Format
     - Samples per symbol
     - Clock, gaps, offset
     - FOE_STAT (offset)
     - BER (bound)
     - Result
   * - ``top_rate_225_full``
     - QPSK
     - 2.25
     - -100 ppm, bursty, 0.01
     - 661 (655.4)
     - 1.34e-3 (3.86e-3)
     - Passed
   * - ``top_rate_237_16qam_full``
     - 16QAM
     - 2.37
     - +100 ppm, random, 0.01
     - none
     - none
     - Failed, still in ACQ_FOE_DA at cycle 200,111 with the register reset
       values, so the model checks have no beat to compare (KI-14)
   * - ``top_rate_237_16qam_startup_full``
     - 16QAM
     - 2.37
     - +100 ppm, random, 0.01
     - 655 (655.4)
     - 1.72e-3 (4.39e-3)
     - Passed
   * - ``top_freq_200_qpsk_full``
     - QPSK
     - 2.0
     - +100 ppm, random, +0.0434
     - 2,813 (2,844.3)
     - 1.21e-3 (3.86e-3)
     - Passed
   * - ``top_freq_200_qpsk_neg_full``
     - QPSK
     - 2.0
     - -100 ppm, random, -0.0434
     - -2,826 (-2,844.3)
     - 1.57e-3 (3.86e-3)
     - Passed
   * - ``top_freq_200_16qam_pos_full``
     - 16QAM
     - 2.0
     - +100 ppm, random, +0.0434
     - 2,844 (2,844.3)
     - 1.65e-3 (4.39e-3)
     - Passed
   * - ``top_freq_200_16qam_neg_full``
     - 16QAM
     - 2.0
     - -100 ppm, random, -0.0434
     - -2,844 (-2,844.3)
     - 1.62e-3 (4.39e-3)
     - Passed
   * - ``top_freq_200_64qam_pos_full``
     - 64QAM
     - 2.0
     - -100 ppm, random, +0.0434
     - 2,844 (2,844.3)
     - 2.17e-3 (3.92e-3)
     - Passed
   * - ``top_freq_200_64qam_neg_full``
     - 64QAM
     - 2.0
     - +100 ppm, random, -0.0434
     - -2,844 (-2,844.3)
     - 2.09e-3 (3.92e-3)
     - Passed
   * - ``top_freq_225_64qam_full``
     - 64QAM
     - 2.25
     - -100 ppm, random, +0.0434
     - 2,845 (2,844.3)
     - 2.26e-3 (3.92e-3)
     - Passed
   * - ``top_freq_250_qpsk_full``
     - QPSK
     - 2.5
     - +100 ppm, random, -0.0543
     - -3,556 (-3,558.6)
     - 1.10e-3 (3.86e-3)
     - Passed
   * - ``top_freq_250_qpsk_pos_full``
     - QPSK
     - 2.5
     - -100 ppm, random, +0.0543
     - 3,553 (3,558.6)
     - 1.02e-3 (3.86e-3)
     - Passed
   * - ``top_freq_250_64qam_full``
     - 64QAM
     - 2.5
     - -100 ppm, random, +0.0543
     - 3,558 (3,558.6)
     - 2.66e-3 (3.92e-3)
     - Passed
   * - ``top_freq_250_64qam_neg_full``
     - 64QAM
     - 2.5
     - +100 ppm, random, -0.0543
     - -3,559 (-3,558.6)
     - 2.46e-3 (3.92e-3)
     - Passed
   * - ``top_kernel_200_64qam_p65_full``
     - 64QAM
     - 2.0
     - +65 ppm, none, -0.0233
     - -1,527 (-1,527.0)
     - 0 in 1,242,108 bits (2.33e-11)
     - Passed
   * - ``top_kernel_200_64qam_m65_full``
     - 64QAM
     - 2.0
     - -65 ppm, none, -0.0233
     - -1,527 (-1,527.0)
     - 0 in 1,242,108 bits (2.33e-11)
     - Passed
   * - ``top_kernel_200_64qam_p100_full``
     - 64QAM
     - 2.0
     - +100 ppm, none, -0.0233
     - -1,527 (-1,527.0)
     - 0 in 1,218,672 bits (2.33e-11)
     - Passed
   * - ``top_kernel_200_64qam_0_full``
     - 64QAM
     - 2.0
     - 0 ppm, none, -0.0233
     - -1,527 (-1,527.0)
     - 0 in 1,242,108 bits (2.33e-11)
     - Passed

``top_freq_225_64qam_full`` ran again on the full build of RTL 04e9b6d, before the six-tap kernel, with
the release dwell of 192 steps of the start-up settings. It reaches tracking
at cycle 4,137 and the FEC sink finds no protocol or framing error. Every
beat and both tap snapshots equal the bit-true model, and every LLR sign
equals the hard decision on its symbol.

The latency rows meet the bound of 200 cycles in every mode. Their results
are given in the following table.

.. list-table:: Latency, full build (``make targets``)
   :header-rows: 1
   :widths: 34 66

   * - Row
     - Result
   * - ``top_latency_full``
     - Passed, 91 to 92 cycles in each of the five modes.
   * - ``top_rate_latency_250_full``
     - Passed. QPSK, 91 to 93 cycles at 2.0 and 107 to 109 at 2.5 samples
       per symbol in each of the five modes, every position within the
       bound of its latency at 2.0, no restart and no bit error in any
       phase at 12 dB.
   * - ``top_rate_latency_250_16qam_full``
     - Passed. 16QAM with the start-up settings, 91 to 93 cycles at 2.0 and
       107 to 109 at 2.5 samples per symbol, every position within its bound,
       no restart, 0 to 3 bit errors per phase at 14 dB.

The range-limit rows drive the loops beyond their range with the start-up
settings. Their results are given in the following table.

.. list-table:: Range limits and timeout restarts, full build (``make targets``)
   :header-rows: 1
   :widths: 34 66

   * - Row
     - Result
   * - ``top_rate_limit_foe_full``
     - Passed. QPSK at 0.0651 of the symbol rate, 22 restarts through state
       timeouts in 150,000 cycles, FOE_CLAMP never set because the loop
       locks to the alias (KI-62), register port answering, snapshot equal
       to the model.
   * - ``top_rate_limit_ted_full``
     - Passed. 2.6 samples per symbol, TED_CLAMP, its interrupt and two
       restarts through a state timeout within 13,934 cycles,
       snapshot equal to the model.
   * - ``top_rate_limit_foe_16qam_full``
     - Passed. 16QAM at 0.0651 of the symbol rate, the header load clipped
       with FOE_CLAMP and its interrupt, two restarts within 9,806 cycles,
       tracking never entered, snapshot equal to the model.

Coarse Estimate Figures
-----------------------

The coarse header estimate of dl_foe is checked by the acq_offset rows, which
read the load on FOE_STAT and require it within 8 units of 2\ :sup:`-16`
turn per symbol of the offset, the proportional pull-in of the pilot loop at
``kp`` 12 (Carrier Recovery, section 2.12). The error of the load is set by
the deviation of the equalizer output from its known point in ACQ_FOE_DA,
about -22 dB of the symbol even without link noise, and the header weights
of section 2.11 spread it over the whole header. The model study
``dv/model/foe_header_study.py`` splits the error of a completion into its
products. The figures of this tree are given in the following table.

.. list-table:: Error of the coarse load, 64QAM, Eb/N0 23.2 dB, start-up settings
   :header-rows: 1
   :widths: 40 30 30

   * - Link
     - Source
     - Error (units)
   * - Reduced build, ``L`` = 256, 2.25002 samples per symbol (TED_SPS
       2.25), +0.0283, Y 6 symbols late, DGD 0.3 symbol, elliptical
       polarization, linewidth 1.6e-6 of the symbol rate, input valid 97 %,
       FEC ready 87 %, singularity guard 16
     - ``top_acq_coarse_link`` (``make test``), RTL and model
     - -1.7
   * - Full build, ``L`` = 256 and 320 (``P`` = 16), 2.25 samples per
       symbol at +/-0.0488 and 2.5 at +/-0.0543, clean link
     - ``top_acq_coarse_full_l256_*`` and ``top_acq_coarse_full_l320_*``
       (``make targets``), RTL and model
     - -0.8 to +1.6
   * - Full build, ``L`` = 256, the link of the first row, and the same
       link without the Y delay
     - ``top_acq_coarse_full_link`` and ``top_acq_coarse_full_link_nodelay``
       (``make targets``), RTL and model
     - +2.3 and +2.3
   * - Full build, the link of the first row at ``L`` = 256, four seeds
     - ``foe_header_study.py --write`` with the default link, seeds 1 to 4
     - -1.7 to +2.3

Loss at Rest
------------

The tracking runs of the full build taken with D = 56, before the last
merge, measured a BER at rest of 3.9e-3 to 5.7e-3, against the test's bound
of 3.86e-3 (the AWGN curve at 5.5 dB). The causes inside the receive chain
are measured by ``make rest-loss``
(``scripts/rest_loss.py``), which runs the floating-point chain and the
bit-true model on a full-build sample file written by ``float_model.py``
with the link of the tracking test at rest: QPSK at Eb/N0 = 7 dB, superframes
of P = 16 and M = 12, 8 taps, N_samp = 32, CPR window 32, seed 1 and
2\ :sup:`20` bits, counted from superframe 250. DD-LMS is forced through
ERR_CTRL (ERR_FORCE, ERR_MODE = 2) by a commit at input block 2200, after
tracking is reached, and counted from superframe 315. The floating-point
DD-LMS takes its phase from a fourth-power estimate over each block and
scales its error by 2, the radial gain of CMA at unit radius. The following
table gives the results, with the distance from the AWGN curve in
parentheses.

.. list-table:: BER at rest, 7 dB, N_samp 32 (``make rest-loss``)
   :header-rows: 1
   :widths: 46 18 18 18

   * - Chain
     - Step shift 10
     - Step shift 11
     - Step shift 13
   * - Least-squares taps, ideal timing and phase
     - 8.7e-4 (0.10 dB)
     - 8.7e-4 (0.10 dB)
     - 8.7e-4 (0.10 dB)
   * - Float CMA without update delay, window 1024
     - 9.2e-4 (0.14 dB)
     - 9.2e-4 (0.14 dB)
     - 1.08e-3 (0.28 dB)
   * - Float CMA with D = 52, window 1024
     - 9.3e-4 (0.15 dB)
     - 9.2e-4 (0.14 dB)
     - 1.09e-3 (0.28 dB)
   * - Float CMA with D = 52, window 32 (whole chain)
     - 1.08e-3 (0.27 dB)
     - 1.07e-3 (0.27 dB)
     - 1.26e-3 (0.41 dB)
   * - Bit-true, CMA
     - 1.12e-3 (0.30 dB)
     - 1.11e-3 (0.30 dB)
     - 1.18e-3 (0.35 dB, ``make penalty``, 2\ :sup:`21` bits)
   * - Float DD-LMS in tracking, D = 52, window 32
     - 2.2e-3 (0.92 dB)
     - 1.08e-3 (0.28 dB)
     - 1.12e-3 (0.30 dB)
   * - Bit-true, DD-LMS forced in tracking
     - 1.8e-3 (0.74 dB)
     - 1.10e-3 (0.29 dB)
     - not run

Every configuration meets the bound. At step shift 10 the step size costs
0.04 dB against the least-squares taps, the update delay 0.01 dB, the CPR
window of 32 symbols 0.12 dB and the fixed point 0.03 dB. Step shift 13
is worse than 10 at rest in this link, probably because it settles more
slowly and its count still holds part of the convergence. DD-LMS at step
shift 10 loses 0.4 to 0.7 dB against CMA. At step shift 11 DD-LMS equals
CMA within 0.01 dB in both models, and at 13 the floating-point DD-LMS is
0.11 dB better than CMA. Forcing DD-LMS therefore does not lower the BER at
rest at step shift 10, the setting of the tracking runs. With the Jones rotation (0.3 rad) and carrier phase (0.7 rad)
at which the testbench fiber starts added to the sample file, the bit-true model at step shift 10 gives 1.15e-3 with CMA and
1.7e-3 with DD-LMS (``make rest-loss`` with ``--angle 0.3 --phase 0.7``).

The receive chain therefore reaches about 1.1e-3 at the settings of the
tracking runs. The tracking runs on the current RTL agree with this (1.1e-3
to 1.4e-3 at rest, Tracking Figures), and so does ``throughput_full`` at
1.07e-3. The earlier rest BER therefore came from the RTL before the last
merge and is not reproduced by the current chain.

Penalty Attribution
-------------------

The distance of the full build from the AWGN curve is split into stages by
running the bit-true model and the floating-point model of ``dv/model`` on the
same sample file. The floating-point model has the algorithms, windows, tap
counts, loop gains, loop delays, error saturation and acquisition dwells of
the block, so it bounds what this implementation can reach. The bit-true
model runs once with probes on the outputs of dl_ingress, the gearbox,
dl_mimo, dl_foe and dl_cpr. Each probed stream is handed to the
floating-point chain from the next stage on, and the output beats are scored
as they leave dl_demap. The penalty of a run is its Eb/N0 less the Eb/N0 at
which the QPSK AWGN curve of SciPy reaches the measured BER, and the loss of a
stage is the rise in penalty when that stage turns bit-true. Every run is
scored over the same transmitted superframes, from superframe 250 (about six
superframes after the bit-true model reports tracking) to the end, which is
2\ :sup:`21` bits.

The sample files are written by ``float_model.py`` with the transmitter and
fiber model of the floating-point model, because ``input.txt`` of a
top-level run does not hold the transmitted bits. The link matches the
top-level tests: QPSK, RRC roll-off 0.25 at two samples per symbol, 8-bit
quantization at 32 LSB RMS, superframes of P = 16 and M = 12, 8 taps,
N_samp = 32, step shift 13, CPR window 32, full build, seed 1. The model
follows the specification with the equalizer, ingress and carrier changes of
this release (D = 52 in the full build, one DC and IQ estimate per
polarization).

The following table gives the stage losses at Eb/N0 = 7 dB without rotation,
measured by ``make penalty``.

.. list-table:: Stage losses at 7 dB (``make penalty``)
   :header-rows: 1
   :widths: 40 16 22 22

   * - Bit-true up to
     - BER
     - Penalty (dB)
     - Stage loss (dB)
   * - None (floating-point chain)
     - 1.155e-3
     - 0.33
     - 0.33
   * - dl_ingress
     - 1.162e-3
     - 0.34
     - 0.00
   * - dl_ted, dl_interp
     - 1.169e-3
     - 0.34
     - 0.01
   * - dl_mimo, dl_grad
     - 1.171e-3
     - 0.34
     - 0.00
   * - dl_foe
     - 1.175e-3
     - 0.35
     - 0.00
   * - dl_cpr
     - 1.185e-3
     - 0.35
     - 0.01
   * - dl_frame, dl_demap (output beats)
     - 1.178e-3
     - 0.35
     - -0.01

Every fixed-point stage adds at most 0.01 dB and all of them together add
0.02 dB, close to the spread of 2\ :sup:`21` bits (about 0.015 dB at this
BER). The distance of the
floating-point chain itself is split by replacing its stages, one at a time
and in order, by ideal ones on the same sample file. The following table
gives these steps, measured by the same run.

.. list-table:: Distance of the floating-point chain at 7 dB (``make penalty``)
   :header-rows: 1
   :widths: 60 20 20

   * - Chain
     - Penalty (dB)
     - Step (dB)
   * - Least-squares 2x2 taps (8 taps, T/2), ideal timing and phase
     - 0.13
     - 0.13
   * - CMA taps at step shift 13 instead of least squares
     - 0.21
     - 0.08
   * - Gardner loop and Farrow instead of ideal timing
     - 0.21
     - 0.00
   * - Viterbi-Viterbi window of 32 instead of 1024
     - 0.33
     - 0.12
   * - Frequency loop ahead of the window (whole chain)
     - 0.33
     - 0.00
   * - Whole chain with one DC estimate per lane
     - 1.49
     - 1.15

The 8-tap filter and the 8-bit input cost 0.13 dB, because 8 taps at T/2
span four symbols of an RRC pulse. CMA gradient noise costs 0.08 dB and the
phase estimate over 32 symbols 0.12 dB. The floating-point frequency detector
takes products of neighbouring symbols and the angle of each block sum, not
the products two apart and the vector average of dl_foe, so it bounds dl_foe
only at rest, where neither loop costs anything measurable. The last row is
the DC removal of the earlier Ingress specification, with one estimate per lane: at exactly two
samples per symbol every known symbol returns to the same lane in every
superframe, the lane means hold about 3 % of the signal power, and removing
them cost 1.15 dB. This was the loss ahead of the equalizer that the earlier
full-build runs showed.

Penalty target
~~~~~~~~~~~~~~

The penalty target is measured by ``make penalty-target``, the row
``penalty_qpsk`` of ``dv/targets.txt``. It runs both models at Eb/N0 = 7 and
8 dB over 2\ :sup:`21` bits each with residual dispersion
(β\ :sub:`2`\ L = 500 ps\ :sup:`2`), DGD of 0.25 symbol, laser phase noise
of 200 kHz combined linewidth and 8-bit quantization, and interpolates the
Eb/N0 of BER 1e-3 between them on a logarithmic BER scale. A run that does not
bracket BER 1e-3 fails. The following table
gives the result.

.. list-table:: Eb/N0 for BER 1e-3, QPSK (``make penalty-target``)
   :header-rows: 1
   :widths: 50 25 25

   * - Receiver
     - Eb/N0 (dB)
     - Distance (dB)
   * - AWGN curve
     - 6.79
     -
   * - Floating-point model
     - 7.13
     - 0.34
   * - Bit-true model
     - 7.14
     - 0.35

The bit-true model is 0.01 dB from the floating-point model, within the
limit of 0.5 dB.

The 16QAM and 64QAM targets are measured by ``make penalty-target-16qam``
and ``make penalty-target-64qam``, the rows ``penalty_16qam`` and
``penalty_64qam`` of ``dv/targets.txt``. They use the same link and
impairments as the QPSK target, with the format and the CMA radius of the
sent superframe (Equalizer, section 3) committed before the first block, and
step shift 11. With the 76 header and pilot symbols of the 256-symbol
superframe on the QPSK ring, the radius is 627 for 16QAM and 649 for 64QAM
(512 for QPSK). There is no frequency offset. The start-up
settings include FOE_LOOP.HDR_AVG 4, so the coarse frequency estimate sums
16 headers. Counting starts at superframe
420, after the CMA, RDE and data-aided FOE dwells, and runs over
2\ :sup:`21` bits. The Eb/N0 points are 10.5 and 12 dB for 16QAM and 15.5
and 17.5 dB for 64QAM.

The floating-point chain for these formats has the timing loop and the
frequency loop of the QPSK chain. Its equalizer takes the CMA error for the
CMA dwell, the RDE error on the rings of the grid up to the end of the
data-aided FOE dwell, and then the DD-LMS error on the decisions after a
blind phase search over each block. Its CMA radius is that of the sent
superframe, and its error gains are those of dl_err relative to CMA at
CMA_RADIUS. Its carrier phase comes from a floating-point blind
phase search with the window of 32. Both chains are scored on the Gray
labels of the Soft Demapping chapter. The following table gives the
results.

.. list-table:: Eb/N0 for BER 1e-3, 16QAM and 64QAM (``make penalty-target-16qam``, ``make penalty-target-64qam``)
   :header-rows: 1
   :widths: 30 20 25 25

   * - Format
     - AWGN curve (dB)
     - Floating-point model (dB)
     - Bit-true model (dB)
   * - 16QAM
     - 10.52
     - 10.94
     - 11.01
   * - 64QAM
     - 14.77
     - 16.11
     - 16.31

For 16QAM the bit-true model is 0.06 dB from the floating-point model, within
the limit of 0.5 dB. At 10.5 dB the BER is 1.68e-3 for the floating-point
chain and 1.77e-3 for the bit-true model, and at 12 dB 2.92e-4 and 3.25e-4.
For 64QAM it is 0.21 dB. At 15.5 dB the BER is 1.69e-3 and 1.91e-3, and at
17.5 dB 3.00e-4 and 3.88e-4. The DC estimate of dl_ingress leaves out the
header zones in these runs. While it took in the header, the 64QAM figure
depended on the estimate at the entry into ACQ_TRACK, which ``DC_SHIFT`` 14
then held, and reached 0.49 dB (KI-110).

``make penalty-64qam-200-ppm``, the row ``penalty_64qam_200_ppm``, runs the
64QAM target at 2.0 samples per symbol with the sample clock 100 ppm fast.
The link is resampled before the quantizer by a Kaiser-windowed sinc of 32
taps, so both chains take the same samples, and the timing loop of the
floating-point chain interpolates with the same sinc, whose error is far
below that of the kernel of dl_interp. The floating-point chain needs
16.11 dB for BER 1e-3 and the bit-true model 16.21 dB, 0.10 dB apart and
within the limit of 0.5 dB. At 15.5 dB the BER is 1.70e-3 and 1.83e-3, and
at 17.5 dB 3.01e-4 and 3.33e-4.
