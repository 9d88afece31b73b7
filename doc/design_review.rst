..
   =============================================================================
   design_review.rst : faults found in the plan and their coverage
   =============================================================================

Design Review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. A second reading of the plan against the
requirements added the rows R2-1 to R2-5, and a review of the signal quality
of the first release added R3-1 to R3-5, and the second release R4-1 to R4-7. The review of the reference-power change and the third-release plan added DR-12 to DR-16, and the review of the closure changes DR-17 to DR-21. Each row gives the failing case,
its severity, the fix taken, and the test or run that covers it. A row whose
test is not yet in the regression says so.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - At 2.0 samples per symbol with the sample clock slightly slow, an input
       block needs ``LANES+1`` interpolants and the highest lane needs base
       ``m-1``. With ``LANES`` output lanes a symbol was dropped every few
       hundred blocks and lock was lost.
     - High
     - Interpolator and gearbox carry ``LANES+2`` interpolants per step with a
       base select from ``m-1``. The elastic buffer absorbs the surplus and
       drains it in input gaps. The input duty limit is stated.
     - ``unit_interp`` (S from 0.99, 66 interpolants in a step), ``top_dr1`` (100 ppm slow with gaps, no slip, exact match with the bit-true model)
   * - DR-2
     - A centroid shift left the equalizer history unshifted, so one symbol
       was lost and one repeated at the shift block.
     - High
     - The history is rebuilt as the shifted stream at the shift block, the
       drop tag carries the dropped samples, and the gradient delay line
       stores the rebuilt history.
     - ``unit_eq`` (drop and repeat at a named block give the unshifted output), ``top_dr2_shift`` (centroid shifts forced in tracking, no cycle slip or header miss, exact match with the bit-true model)
   * - DR-3
     - Centroid control re-requested every persistence period while its first
       shift was in flight, so several shifts fired.
     - Medium
     - One request outstanding, persistence held until the landing plus
       ``D`` updates.
     - ``unit_eq`` (persistence 16, one request per landing plus D), assertion ``a_one_outstanding`` in ``dl_grad_sva``
   * - DR-4
     - With the outputs swapped or offset, dl_foe took known symbols at the
       same lanes for both outputs and QAM lock failed.
     - High
     - dl_frame publishes per-output header sequence and position at a named
       block, and known symbols are read once at the dl_foe stage.
     - ``unit_frame`` (published mapping, swap, offset), ``unit_foe`` (mapping with swapped sequences). The 16QAM acquisition run waits for QAM
   * - DR-5
     - The singularity rebuild mirrored the taps about ``N-1`` and moved Y to
       the symbol midpoints.
     - Medium
     - Mirror about the X main tap with on-time parity.
     - ``unit_grad_sing``, ``unit_grad_sing_ungated`` and
       ``unit_grad_sing_full`` (rebuilt Y rows against the formula at every
       tap count 8 to 24, and the meetings with a tap load, ``eq_init``, a
       freeze and a landing). ``top_sing`` and ``top_sing_meet`` (rebuild
       under S3 rotation, counted once, no restart, model match)
   * - DR-6
     - ``DP_RESET`` during a pending commit left a stale target or units on
       different settings.
     - High
     - Both resets leave the shadow registers active in every unit, cancel
       named-block actions with a flag, restart the sequence number and
       compare targets with serial arithmetic.
     - ``top_dr6``, ``top_dr6_wrap`` (block sequence number wraps while a pilot bank swap is pending), ``unit_csr`` (reset applies the pending commit), proof ``formal_csr_data``
   * - DR-7
     - ``DP_RESET`` with ``tready`` low withdrew a presented beat, and a
       restart in mid-superframe left the FEC without ``tlast``.
     - High
     - The presented beat is held, the open superframe is closed with
       ``tlast`` and the abort flag, and output resumes at a superframe start
       with the discontinuity flag.
     - ``top_dr7``, ``top_reset_dp``, ``top_dr7_burst`` (slip burst restart in mid-superframe), ``unit_demap``, AXI4-Stream assertions in ``dl_demap_sva``
   * - DR-8
     - Several datapath readers needed pilots each cycle from a one-port
       memory, and a released bank was still read while APB refilled it.
     - Medium
     - One datapath reader at the dl_foe stage, known symbols as sideband,
       and the released bank read-only to APB until dl_foe has switched.
     - ``unit_csr`` and ``top_regs`` (locked bank gives ``pslverr``), ``top_dr8_pilot`` (two pilot and header changes under traffic, no false cycle slip, exact match with the bit-true model)
   * - DR-9
     - Sample-domain settings were said to land on the same symbol as the
       symbol-domain ones.
     - Medium
     - Sample-domain settings take effect at a defined input block and the
       first symbol block built from it is marked.
     - ``unit_ingress`` and ``unit_interp`` (named-block settings, marked block), proof ``formal_csr_ctrl`` (sample stage). A top-level skew and AGC change under traffic is not yet a test
   * - DR-10
     - The design sizes exceed what layout and simulation can take whole.
     - Medium
     - Layout unit by unit on the reduced build, synthesis per unit at full
       size, targets on the full build, mutants on unit testbenches.
     - ``make synth`` on the reduced build for all twelve units and ``make synth-<unit>`` at full size for three (README). ``make pnr`` lays out every unit whole, and dl_csr, dl_mon and dl_ted pass every layout check. The other units are not yet laid out (KI-337)
   * - DR-11
     - At 8 lanes a 500 MHz offset exceeds the fourth-power estimator range.
     - Low
     - Reduced-build tests state the offset as a fraction of the symbol rate.
     - ``unit_foe`` states offsets as turns per symbol. ``top_foe`` runs at 0.01 of the symbol rate in the reduced build
   * - R2-1
     - With the step shift applied after a fixed top-of-accumulator tap, the
       taps could not follow 100 krad/s at any setting.
     - High
     - The step shift is the total shift from gradient to tap LSB, and the
       gradient sum is normalized for ``N_samp``.
     - ``unit_eq`` (step shift and normalization), tracking runs of ``make targets``
   * - R2-2
     - After an elastic-buffer slip, misaligned LLRs left as good data until
       the header was missed.
     - High
     - The marked block closes the superframe with the abort flag, the lost
       symbols are restored by a realigning shift, and output resumes at a
       confirmed header with the discontinuity flag.
     - ``unit_frame`` (slip while tracking: abort, realignment), ``top_slip_slow`` and ``top_slip_fast`` (front-end stall and catch-up with the sample clock slow and fast)
   * - R2-3
     - A full output FIFO could drop the ``tlast`` or abort beat and merge two
       superframes.
     - High
     - One FIFO entry is reserved for a closing beat. After a drop the rest of
       the superframe is discarded and closed with ``tlast`` and abort.
     - ``unit_demap`` (overflow under backpressure, reserved closing beat)
   * - R2-4
     - ``DP_RESET`` applied a pending commit but cancelled its pilot bank swap.
     - High
     - The bank selection is part of the committed configuration and is
       applied with it.
     - ``unit_csr`` (reset applies the pending commit with its bank), proof ``formal_csr_data``
   * - R2-5
     - A format change reached the late polarization up to 16 symbols early in
       dl_cpr when Y runs behind X.
     - Medium
     - dl_frame publishes the superframe start of each output as block and
       lane, and dl_cpr and dl_err select the format and the CMA radius per
       lane and polarization ahead of the alignment.
     - ``top_fmt_switch``, ``unit_cpr_lane``, ``unit_err_lane``,
       ``unit_frame``
   * - R3-1
     - At exactly two samples per symbol a superframe of 256 symbols puts
       every header and pilot symbol on the same lane in every superframe.
       The per-lane DC and IQ estimates held the mean of those known
       symbols, and subtracting it cost 1.15 dB at 7 dB.
     - High
     - One DC estimate per polarization and rail and one IQ gain and phase
       estimate per polarization, each from the sum over the lanes of the
       block. The correction is still applied in every lane.
     - ``make penalty`` (stage loss of dl_ingress), ``unit_ingress``.
       ``top_ingress`` still fails for another cause (KI-2)
   * - R3-2
     - The gradient was normalized to ``S`` positions, so the update gain per
       block of the full build was eight times that of the reduced build at
       the same step shift, and at step shift 10 the full-build taps swung
       with a period of four update delays.
     - Medium
     - The gradient is the mean over the used positions, so a step shift
       means the same adaptation per symbol in both builds. The settings for
       acquisition (11) and tracking (10) are stated in the equalizer
       section.
     - ``unit_eq``, ``top_tracking_red_sym``, tracking rows of
       ``make targets``
   * - R3-3
     - The update delay held delay registers that computed nothing (D = 64
       full, 71 reduced), which adds lag under fast rotation.
     - Medium
     - The padding stages of dl_mimo, dl_grad and dl_foe are removed. D is
       52 in the full build and 56 in the reduced build, the same in every
       error mode, with the depth of blind phase search kept in dl_cpr.
     - ``formal_eq_landing`` (update lands at n + D), ``unit_err`` (same
       latency in every mode), ``top_latency``
   * - R3-4
     - With a carrier offset of 0.01 of the symbol rate a single read of the
       frequency estimate spread by about 100 LSB, and two seeds slipped a
       cycle during acquisition.
     - Medium
     - The fourth powers are brought to one scale by half-octave steps, the
       block sums are averaged as vectors, the products are taken between
       symbols two apart, and the integrator shift follows the update count.
     - ``top_foe`` (seeds 1 to 20 by hand, seed 1 in ``make test``),
       ``unit_foe``
   * - R3-5
     - With a steady carrier phase the header and pilots, which repeat in
       every superframe, left a pseudo-covariance in the samples that the
       blind IQ estimate took for an imbalance. The X gain estimate of
       ``top_ingress`` settled 2 to 37 LSB away from the imbalance on seeds 1
       to 6.
     - Medium
     - After frame lock the blocks whose samples lie near a superframe
       header, with margins for the skew stage and the pulse tails, are left
       out of the estimate. The unit takes the superframe start from dl_frame
       and places it on the gearbox block starts, and the update waits for
       those flags (IQ loop delay 23 blocks).
     - ``unit_ingress`` (zones after a lock and a relock). ``top_ingress``
       still fails on four seeds for the pilot residue and the estimate noise
       (KI-2)
   * - R4-1
     - A single-pilot quadrant decision is wrong by noise at about 1.5e-3 per
       pilot for QPSK at Eb/N0 = 7 dB, and the quadrant-jump flags of dl_cpr
       are frequent in the link channel, so a noise error next to a flag was
       taken as a cycle slip and turned the following symbols
       (``top_slip_fast`` and ``top_dr6_wrap`` failed).
     - High
     - A pilot decides a slip only inside a cone of 29.4 degrees around the
       centre of another quadrant. A pilot outside the cone is skipped, so
       a real slip is taken at the next pilot from the same flag. The false
       rate falls to 9.2e-5 per pilot.
     - ``unit_frame`` (tilted pilots inside and outside the cone),
       ``top_slip_fast``, ``top_dr6_wrap``
   * - R4-2
     - With 76 known symbols at the corners of a 256-symbol superframe, the
       CMA radius of the 64QAM grid alone left the equalizer output at 0.86
       of the grid amplitude, where RDE with nine rings stays, and the
       bit-true model did not reach BER 1e-3.
     - High
     - The equalizer specification states the CMA radius as that of the
       transmitted stream, header and pilots included, and the top-level
       tests and the penalty flow program it.
     - ``top_qam64``, ``penalty_64qam``
   * - R4-3
     - A datapath reset held without steps, then a superframe aborted before
       its first full beat: the abort beat carried two pairs from before the
       reset with ``tkeep = 0011``.
     - Medium
     - The slot flags of the two rotation stages of dl_demap_pack are reset.
     - ``unit_demap_reset``
   * - R4-4
     - A commit that makes ``RDE_WINDOW`` smaller during ACQ_RDE, after the
       window holds more levels than the new size: the window count ran past
       its last value and the window closed only after 32,768 steps.
     - Low
     - A window that holds the new number of levels or more closes at the
       next step (Monitor, Lock Tests of RDE and Data-Aided FOE).
     - ``model_pytest`` (model rule). No RTL test yet
   * - R4-5
     - The register map said ``irq`` is high while IRQ_PEND is nonzero, while
       the Monitor specification and the RTL make it a register one cycle
       later.
     - Low
     - The register map states the registered timing.
     - ``top_regs`` reads IRQ_PEND only, so no test checks the cycle
   * - R4-6
     - A 64QAM stream in the reduced build, where the 64 corner symbols of
       the header fill 16 blocks: the filtered power of the AGC settled test
       left the window of an eighth of the target once per superframe, so
       the acquisition never left ACQ_AGC.
     - High
     - The settle filter shift is 3 + log2(64 / LANES), so the filter spans
       the same number of symbols in every build (Ingress, section 8.3).
     - ``top_qam64``, ``unit_ingress``
   * - R4-7
     - After lock a header or pilot symbol of 16QAM or 64QAM lies on the
       reference ring, off the grid, and its grid decision biased DD-LMS and
       the phase search.
     - Medium
     - The search and the equalizer error take the QPSK point of the ring in
       the symbol's own quadrant (Carrier Recovery, section 1.4), not the
       known symbol, because the dl_cpr output still has a quarter-turn
       ambiguity per output.
     - ``unit_cpr``, ``unit_err`` (marks in one symbol of four),
       ``top_qam64``
   * - DR-12
     - The AGC holds the power of the whole stream, and header and pilots sat
       at the constellation corners, so after QPSK to 64QAM at P = 16 and
       L = 96 the 64QAM data arrived at 0.72 of the grid amplitude.
     - High
     - Every format is placed at one reference power, and header and pilots
       are QPSK points on the reference ring in every format, so the stream
       power equals the data power (Carrier Recovery, section 1.4).
     - ``top_fmt_agc_l96`` and ``top_fmt_agc_l1024`` (QPSK to 64QAM, back and
       to 16QAM with the AGC running, P = 16): lock held, AGC gain within 3 %
       and SIG_X within 10 % across each change, model match. 64QAM misses
       its AWGN bound at L = 96 (KI-50) and meets it at L = 1024.
       ``top_fmt_switch``,
       ``top_fmt_switch_back``, ``top_fmt_switch_16_64`` and
       ``top_reconf_fmt`` pass
   * - DR-13
     - With Y 16 symbols behind X, a change landing at X's superframe start
       rotated Y's last QPSK symbols by a blind phase search estimate on the
       64QAM grid.
     - Medium
     - The change lands per output at its own superframe start on both sides
       of the alignment, and the phase windows restart at the first symbol of
       the new format (Carrier Recovery, section 3.1).
     - ``top_fmt_offset_m16`` to ``top_fmt_offset_p16`` (offsets -16, -1, 0,
       +1 and +16, W = 8 and 64, both directions, model match): all five
       pass with no bit error after the change to 64QAM at 26 dB. The
       full-build rows of ``make targets`` have not been run
   * - DR-14
     - ``DP_RESET`` between COMMIT and the landing of a commit that changes P,
       M and the pilot sequence left the datapath with the new P and M but
       the old bank.
     - High
     - The bank select is a shadowed setting that dl_csr applies with the
       rest of a pending commit when the datapath leaves reset, and dl_foe
       leaves reset reading the committed bank.
     - ``unit_csr`` (a swap pending at the reset is applied, the released bank
       takes the first write after the reset and the new bank refuses it),
       ``top_dr14`` and every ``top_dr14_*`` row of ``make targets``
       (reset points one block apart from 198 blocks before the target to
       102 after it, lock on the new frame, no false slip, model match)
   * - DR-15
     - Dwells count blocks, so a reduced-build pass says nothing about the
       full build, and 500 MHz at 2.5 samples per symbol is 0.0543 turn per
       symbol.
     - Medium
     - The target is measured on the full build with the start-up settings
       of the Monitor specification. Reduced-build runs show function only.
     - ``top_acq_full_*``, ``top_acq_irq_full_*`` and
       ``top_acq_corner_full_*`` (``make targets``), the acq test: first
       beat at 72,496 and 56,112 symbols for QPSK and 113,454 and 84,783 for
       64QAM at +0.0543 and -0.0543, and 54,047 to 111,374 with the sample
       clock 100 ppm off and gaps. 16QAM reaches the first beat at 95,022
       symbols at -0.0543 and misses the target at +0.0543 (357,153 symbols
       after two ACQ_FOE_DA timeouts, KI-58, KI-100)
   * - DR-16
     - A whole-unit layout threshold of 70,000 cells left no memory margin on
       the 24 GB build host, where about 30,000 cells route in an hour and
       detailed routing of dl_csr alone reached 8.8 GB.
     - Low
     - Every unit is laid out whole from its synthesis netlist, one layout
       run at a time with a memory cap and a time limit, and the cells, wall
       time and peak memory of every run are recorded.
     - ``make pnr UNIT=<unit>`` laid out dl_csr, dl_mon and dl_ted
       of this release with no miss, dl_ted (48,185 cells) at a peak of
       15.7 GB in detailed routing. dl_frame (60,544 cells) ran out of a
       22 GB cap in detailed routing, dl_foe reached global route at 4.7 GB,
       and the other units are not laid out, so the check is not met
       (KI-337). Every run records its peak memory over its whole process
       tree (KI-160), and the memory limit applies to each process and not
       to the run (KI-201)
   * - DR-17
     - A DC estimate per lane at P = 16, L = 1,056 and a steady carrier phase
       learns the pilots, because each pilot lands on the same two lanes of
       every block, and subtracts a mean of 5 to 6 LSB from every sample.
     - High
     - One DC estimate per polarization and rail, shared by all lanes
       (Ingress, section 5).
     - ``unit_ingress`` (one shared estimate per rail). The 64QAM row at
       L = 1,056 on a steady phase is not yet written
   * - DR-18
     - With 2 LSB of front-end DC per rail, holding the estimate in the header
       zones leaves the estimate learnt before lock fading over about 17,500
       blocks, and a plain restart relearns the offset as slowly.
     - High
     - At the first lattice after reset the estimate keeps its value, so the
       offset stays corrected, and its leak shift grows from 9 - log2(LANES)
       to DC_SHIFT, held in the header zones, which sheds the known-symbol
       mean taken in before the lock (Ingress, section 5.1). Where the zones
       leave fewer than 64 samples per superframe (L = 96 in the reduced
       build) the estimate restarts from zero with the growth from 10, and
       the offset is relearnt over about 1,024 superframes.
     - ``unit_ingress`` and the ``top_dc_*`` rows. The relearning at
       L = 96 in the reduced build is listed as KI-301, and KI-287 is not
       remeasured
   * - DR-19
     - The fine frequency step divided the summed pilot differentials by P,
       but the gap across the header is P + 64, so at L = 96 the correction
       was about three times the residual.
     - High
     - The sum over whole superframes is divided by the summed gaps, L per
       superframe, through a constant reciprocal table, and only pairs
       derotated after the coarse load count (Carrier recovery).
     - Not in this release (KI-100)
   * - DR-20
     - A QPSK-to-64QAM change in ACQ_TRACK made a coarse load in traffic, the
       anchor rule discarded the running anchor, and output stopped for four
       to five superframes.
     - High
     - In ACQ_TRACK the running frequency and anchor are kept across format
       changes and re-mappings.
     - ``top_fmt_switch``, ``top_fmt_switch_back`` and the
       ``top_fmt_offset_*`` rows change QPSK to 64QAM and back in ACQ_TRACK
       at the testbench's carrier offset of 0.01 of the symbol rate. They
       check that no superframe is aborted and every beat equals the
       bit-true model, and the ``top_fmt_offset_*`` rows also check that
       lock is kept and no bit error occurs at Eb/N0 26 dB (KI-51 lists the
       two seed rows that fail). No row counts coarse loads. A change of
       superframe length in traffic ends in a frame loss and a restart
       (``top_reconf_length``), so the length-change part of the test is not
       run as written.
   * - DR-21
     - A CI budget of 45 minutes exceeded the requirements' aim of half an
       hour once every unit runs at the top level.
     - Medium
     - CI aims at half an hour on an 8-core host and must stay inside 120
       minutes on a 2-core host. Verilator builds go through ccache, rows run
       longest first, and known failures must fail on their listed check.
     - The clean-clone ``.ci/run`` timed per stage in the README (CI run
       time). The half-hour aim is not met
