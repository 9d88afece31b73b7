..
   =============================================================================
   monitor.rst : dl_mon acquisition, SNR, counters and interrupt
   =============================================================================

Monitor (dl_mon)
================

dl_mon runs the acquisition state machine, estimates signal and noise power
from the superframe header, hands the noise variance to dl_demap, and keeps
the counters, the sticky status bits and the interrupt. The state machine and
the estimator step with ``frm.step`` and see the block that dl_frame presents
on ``frm``. They are reset by the datapath reset. The counters, the sticky
bits, the power registers and ``irq`` are reset by ``rst_n`` only, so they
survive ``CTRL.DP_RESET``. dl_mon applies the committed configuration at its
own block (``frm.sb.seq``) with a symbol-stage ``dl_cfg_stage``, and every
configuration field named below is that stage's active value. The state
machine decides in the step of the block itself, so a committed value is used
from the step after the one in which block ``target`` is on ``frm``, and that
step still uses the old value.

A void block, one with ``frm.sb.live`` low, is ignored. It is not a step of
the state machine, it holds no header symbol or superframe start for the
estimator, and no configuration is applied at it. In this section a step
means a step with a live block.

Ports
-----

The following table lists the ports of dl_mon.

.. list-table:: Ports of dl_mon
   :header-rows: 1
   :widths: 18 10 20 52

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Block reset, for counters, sticky bits and power registers
   * - ``dp_rst_n``
     - in
     - 1
     - Datapath reset, for the state machine and the estimator
   * - ``frm``
     - in
     - ``dl_frm_if.dst``
     - Framed blocks from dl_frame
   * - ``err``
     - in
     - ``dl_err_if.dst``
     - Equalizer error from dl_err, for the RDE lock test
   * - ``cpr``
     - in
     - ``dl_cpr_if.dst``
     - Carrier-corrected symbols from dl_cpr, for the separation test
   * - ``stat``
     - in
     - ``dl_stat_if.mon``
     - Status and events of the datapath units
   * - ``ctl``
     - out
     - ``dl_ctl_if.mon``
     - Acquisition controls
   * - ``cfg_if``
     - in
     - ``dl_cfg_if.unit``
     - Committed configuration
   * - ``regs``
     - in, out
     - ``dl_mon_if.mon``
     - Register link to dl_csr
   * - ``irq``
     - out
     - 1
     - Level interrupt

Acquisition State Machine
-------------------------

The state machine has the states of ``acq_e``, listed with their lock tests in
the following table. The sequence depends on ``fmt``. QPSK runs AGC, timing,
CMA, frame and tracking. 16QAM and 64QAM add RDE after CMA and data-aided FOE
after frame lock. The encoding is the one read in STATUS.ACQ_STATE and used as
the index of ACQ_TIME.

.. list-table:: Acquisition states
   :header-rows: 1
   :widths: 8 16 38 16 22

   * - Code
     - State
     - Lock test
     - Next state, QPSK
     - Next state, 16QAM and 64QAM
   * - 0
     - ACQ_AGC
     - ``stat.agc_settled``
     - ACQ_TIMING
     - ACQ_TIMING
   * - 1
     - ACQ_TIMING
     - ``frm.sb.ted_lock < ted_lock_thresh`` (unsigned)
     - ACQ_CMA
     - ACQ_CMA
   * - 2
     - ACQ_CMA
     - the last separation decision found the outputs separated
     - ACQ_FRAME
     - ACQ_RDE
   * - 3
     - ACQ_RDE
     - a window has closed in the state and ``M <= rde_thresh``
     - ACQ_FRAME
     - ACQ_FRAME
   * - 4
     - ACQ_FRAME
     - ``stat.frame_lock``, and for QPSK also ``stat.foe_final``
     - ACQ_TRACK
     - ACQ_FOE_DA
   * - 5
     - ACQ_FOE_DA
     - ``stat.foe_loaded`` and ``stat.foe_perr <= da_bound``
     - ACQ_TRACK
     - ACQ_TRACK
   * - 6
     - ACQ_TRACK
     - none
     - (restart only)
     - (restart only)

The format is ``fmt`` of the active configuration of the step, and the value
3 acts as QPSK. ACQ_RDE and ACQ_FOE_DA are entered only with 16QAM and
64QAM. A format change while the machine is in one of them does not end the
state early.

Both resets put the machine in ACQ_AGC. In every step, ``n`` is the number
of steps since the state was entered, counting the current step and
saturating at 65535. In a state other than ACQ_TRACK the machine moves to the
next state when ``n >= dwell[s]`` and the lock test holds. Otherwise, when
``timeout[s]`` is not zero and ``n >= timeout[s]``, it restarts in ACQ_AGC.
A timeout of zero disables the timeout. Advancing wins over a timeout in the
same step. ``timeout[ACQ_TRACK]`` is not used, ``dwell[ACQ_TRACK]`` holds the
output release (Controls section), and ``timeout[ACQ_FRAME]`` also sets the
lock lapse of ACQ_TRACK.

QPSK has no data-aided FOE state, so its lock test of ACQ_FRAME also checks
the frequency. ``stat.foe_final`` is the settled-frequency tag of dl_foe
(Carrier Recovery), taken as it is in the cycle of the step, and dl_foe
copies the same tag into ``sb.fo_final`` of the blocks it derotates. Every
restart clears the frequency loop and its lock test, and ``foe_run`` rises
only in ACQ_FRAME. A relock in which the gearbox kept its alignment can
therefore have ``stat.frame_lock`` within a few steps, long before the loop
has pulled in, and the tag holds the machine in ACQ_FRAME until it has. The
tag needs at least three lock windows after ``foe_run`` rises, 96 updates
at the reset values, so a QPSK stay in ACQ_FRAME lasts at least that long.
The timeout of ACQ_FRAME bounds this wait. For 16QAM and 64QAM the
frequency is tested in ACQ_FOE_DA.

In ACQ_TRACK the machine restarts in ACQ_AGC in a step where any of the
following holds:

* ``stat.frame_loss`` has been high in a cycle after the previous step, up
  to and including the cycle of this step.
* Slip burst: ``slip_burst`` is not zero and the number of slip events in
  the current slip window, counting the current step, reaches
  ``slip_burst``. A step adds one event when its block carries
  ``frm.sb.slip`` and one more when ``stat.frame_cslip`` has been high in a
  cycle after the previous live step, up to and including the cycle of this
  step. The windows are 1024 blocks long and the first one starts at the
  first step in ACQ_TRACK.
* SNR low: the SNR test of an estimate fails (see below).
* Lock lapse: ``timeout[ACQ_FRAME]`` is not zero and ``u >= timeout[ACQ_FRAME]``,
  where ``u`` is the number of consecutive steps in ACQ_TRACK with
  ``stat.frame_lock`` low, counting the current step and saturating at
  65535. ``u`` starts from zero at the entry into ACQ_TRACK and returns to
  zero in every step with ``stat.frame_lock`` high.

dl_frame can leave its lock without ``stat.frame_loss``, when a committed
change of the superframe length sends the lock controller to SEARCH or when a
realignment after a slip is not confirmed (Superframe Handling, Lock
Controller). The lock lapse bounds the search that follows by the timeout of
ACQ_FRAME, which already bounds the first search. A length that the line does
not carry therefore ends in a restart, and a length that the transmitter has
changed together with the commit is found again without one, as long as the
search ends within the timeout.

Every restart sets ERR_STATUS.ACQ_RESTART and counts in CNT_ACQ.RESTART. A
timeout also sets ACQ_TIMEOUT, a slip burst SLIP_BURST and a failed SNR test
SNR_LOW, and every cause present in the step sets its bit. A lock lapse is a
loss of superframe lock and sets FRAME_LOSS and counts in CNT_LOCK.LOSS. A
cycle with both a lock lapse and ``stat.frame_loss`` counts one loss. Each
entry into ACQ_TRACK sets ERR_STATUS.TRACK and counts in CNT_LOCK.LOCK, before
the output release when a release dwell is programmed.

AGC settling is a level from the sample domain, sampled in the step. Its
block of arrival therefore depends on input gaps. The AGC dwell should be
programmed longer than the settling time so that the dwell decides the
transition.

Lock Tests of RDE and Data-Aided FOE
------------------------------------

The RDE lock test measures how far the equalizer has converged by the mean
magnitude of its error. In every step the level

``lambda = sum of |e.re| + |e.im|`` over both outputs and all lanes of
``err.e``

is taken when ``err.valid`` is set, and is 0 otherwise. It is exact in
``ERR_W + 1 + log2(2*SYMBOLS)`` bits. The level of step ``n`` enters the
window in step ``n + 2``, after the lane sums and the group sums. Every step
in which the machine enters a state, including a restart, starts a new
window, which holds no level. Each later step adds the level that enters in
it, and the step that adds the ``2^rde_window``-th level closes the window.
When a commit makes ``rde_window`` smaller while the window already holds
that many levels or more, the next step closes it. It sets

``M = floor(S_w / 2^(rde_window + log2(2*SYMBOLS)))``,

where ``S_w`` is the window sum, and the next window starts empty. ``M`` is
the mean error magnitude per symbol in error LSBs, 9 bits. The lock test in
a step uses ``M`` and the closed flag as they were before the step. The
error magnitude (L1) is taken instead of the error power, because it needs no
multiplier per symbol and falls in the same way as the power.

ACQ_RDE runs before frame lock, so dl_err takes every symbol as data and
measures the header and pilot symbols against the nearest ring of the format.
Their ring, of radius ``sqrt(32768)`` = 181.0 LSB, is the ring of QPSK and the
middle ring of 16QAM, so they add nothing to ``M`` there. In 64QAM it lies
between the rings of radius 162.9 and 197.5 LSB and is taken to the outer
one. Each header and pilot symbol then carries the RDE error of a 16.5 LSB
deviation of the radius even without noise, in a share ``(64 + pilot_groups)/L``
of the symbols (4.6 % with the register defaults), and ``rde_thresh`` for
64QAM must allow for that floor.

The lock test of ACQ_FOE_DA reads two status outputs of dl_foe (Carrier
recovery, section 2.9): ``stat.foe_loaded``, set when the coarse estimate from the
header has loaded the frequency loop, and ``stat.foe_perr``, the filtered
magnitude of the pilot phase error. ``da_bound`` is in the same unit as
``stat.foe_perr``, 2\ :sup:`-16` turn.

The settings of the lock tests are given in the following table, all in
ACQ_LOCK.

.. list-table:: Lock test settings
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Width
     - Use
   * - ``rde_window``
     - 4
     - Window of ``2^rde_window`` steps, 1 to 32768.
   * - ``rde_thresh``
     - 9
     - Largest ``M`` that passes.
   * - ``da_bound``
     - 16
     - Largest ``stat.foe_perr`` that passes.

Separation Test of ACQ_CMA
--------------------------

The centre spike that ``ctl.eq_init`` loads is a stationary point of the CMA
cost when the Jones matrix splits each transmitted polarization evenly
between the two inputs, for example a real rotation by pi/4 or the mix
[1, j; j, 1]/sqrt2. The equalizer then stays at the spike and both outputs
carry a mix of the two transmitted signals. dl_mon detects this from the
equalizer outputs and requests a kick of the taps (``ctl.eq_kick``, see
Controls), which moves the bank off the stationary point.

For two separated outputs the powers ``|y_x|^2`` and ``|y_y|^2`` are
independent, and their covariance is zero for every format. For an even mix
of two independent signals with kurtosis ``k = E|s|^4 / (E|s|^2)^2`` the
covariance is ``(k - 2)/2`` of the product of the mean powers, which is -0.5
for QPSK, -0.34 for 16QAM and -0.31 for 64QAM. At a rotation by ``theta``
away from separation it is ``sin(2*theta)^2 * (k - 2)/2`` of that product.

In every step the block on ``cpr`` gives, for each lane ``k`` with
``x = cpr.r[0][k]`` and ``y = cpr.r[1][k]``,

``p_k = floor((x.re^2 + x.im^2) / 128)`` and ``q_k = floor((y.re^2 + y.im^2) / 128)``,

which are 0 when ``cpr.sb.live`` is low. The step sums are
``P = sum(p_k)``, ``Q = sum(q_k)`` and ``R = sum(p_k * q_k)`` over all
lanes, all exact. The sums of step ``n`` enter the window in step ``n + 4``,
after the squares, the products and two adder stages. The window restarts
as the RDE window does. Every step in which the machine enters a state,
including a restart, starts a new window, which holds no sums. Each later
step adds the sums that enter in it, and the step that adds the 256th closes
the window. The next window starts empty. With ``s = 8 + log2(SYMBOLS)``
and ``S_P``, ``S_Q`` and ``S_R`` the window sums, the closing step takes the
means

``a = floor(S_P / 2^s)``, ``b = floor(S_Q / 2^s)`` and ``c = floor(S_R / 2^s)``,

and the outputs are found mixed when

``32 * (a*b - c) > 7 * a*b``,

that is, when the covariance is negative and larger than 7/32 of ``a*b`` in
magnitude. A change of the output power common to both outputs, as while the
equalizer builds up after ``ctl.eq_init``, gives a positive covariance and is
not taken for a mix. The test of a window that closes in step ``m`` decides
in step ``m + 3``, after the product ``a*b`` and the difference. A step in
``m + 1`` to ``m + 3`` that enters a state or restarts discards it. The
constants of the test are given in the following table.

.. list-table:: Separation test constants
   :header-rows: 1
   :widths: 30 20 50

   * - Constant
     - Value
     - Use
   * - Power scale
     - 1/128
     - ``p_k`` and ``q_k`` in 13 bits, 256 at the reference power
   * - Window
     - 256 steps
     - Sums per decision
   * - Threshold
     - -7/32
     - Covariance relative to ``a*b`` below which the outputs are mixed

Without noise and before the equalizer has moved, the test passes at every
state within 0.36 rad (QPSK), 0.46 rad (16QAM) or 0.50 rad (64QAM) of
separation, so a link that converges normally is not found mixed. The test runs in every state,
and only its decisions in ACQ_CMA are used. Windows close in steps 256, 512
and 768 of ACQ_CMA, so the start-up dwell of 1,024 steps holds three
decisions, in steps 259, 515 and 771, and later windows close every 256
steps.

The decisions in ACQ_CMA also form its lock test. A flag ``sep_ok`` is
cleared at the end of every step that enters a state or restarts, and in
any other step it is set at the end of a step that holds a decision of
separated outputs and cleared at the end of a step that holds a decision of
mixed outputs. The lock test of ACQ_CMA in a step is ``sep_ok`` as it was
before the step. ACQ_CMA therefore ends at or after its
dwell only once the last decision of the stay found the outputs separated,
and a stay without a decision does not end. After a kick the state lasts
until a later window finds the outputs separated, so the equalizer runs
CMA for about 256 steps after the kick at least.

Controls
--------

The ``ctl`` outputs are registers that change at the end of the step in
which the state changes, so every symbol unit sees a new state from its next
step on. The values per state are given in the following table. ACQ_RDE has
the controls of ACQ_CMA, and ACQ_FOE_DA those of ACQ_FRAME.

.. list-table:: Controls per state
   :header-rows: 1
   :widths: 20 13 13 13 13 14 14

   * - State
     - ``agc_run``
     - ``ted_run``
     - ``eq_run``
     - ``foe_run``
     - ``frame_run``
     - ``track``
   * - ACQ_AGC
     - 1
     - 0
     - 0
     - 0
     - 0
     - 0
   * - ACQ_TIMING
     - 1
     - 1
     - 0
     - 0
     - 0
     - 0
   * - ACQ_CMA, ACQ_RDE
     - 1
     - 1
     - 1
     - 0
     - 0
     - 0
   * - ACQ_FRAME, ACQ_FOE_DA
     - 1
     - 1
     - 1
     - 1
     - 1
     - 0
   * - ACQ_TRACK
     - 1
     - 1
     - 1
     - 1
     - 1
     - release rule

``ctl.track`` is the output release for dl_demap. It is registered at the
end of every step as

``track_next = (state_next = ACQ_TRACK) and (ctl.track or not qam or r >= dwell[ACQ_TRACK])``,

where ``qam`` is true when the format of the step is 16QAM or 64QAM, and
``r`` is ``n`` when the machine is in ACQ_TRACK in the step and 0 in the
step that enters ACQ_TRACK. The release therefore follows the entry by
``dwell[ACQ_TRACK]`` steps for 16QAM and 64QAM and comes with the entry for
QPSK, and once given it holds until the next restart. A format change in
ACQ_TRACK does not take it back. The dwell lets DD-LMS, which the equalizer
uses from ACQ_TRACK on, converge before the first superframe is released.
Its loop gain per step is the same in both builds (Equalizer, section 7), so
the same value serves both.

``ctl.err_mode`` is registered with the other controls, from the next state
and the format of the step, as listed in the following table. With QPSK the
error stays CMA in every state, and software selects RDE or DD-LMS for QPSK
through ``err_force``. dl_err applies ``ctl.err_mode`` to the 16QAM and
64QAM symbols outside ACQ_TRACK only, and takes the mode of each symbol from
the format of its own lane (Equalizer, section 5.1).

.. list-table:: Error mode per state
   :header-rows: 1
   :widths: 40 30 30

   * - State
     - QPSK
     - 16QAM, 64QAM
   * - ACQ_AGC to ACQ_CMA
     - ERR_CMA
     - ERR_CMA
   * - ACQ_RDE, ACQ_FRAME, ACQ_FOE_DA
     - ERR_CMA
     - ERR_RDE
   * - ACQ_TRACK
     - ERR_CMA
     - ERR_DD

``ctl.eq_init`` is high for exactly the first step in ACQ_CMA, from the edge
that enters the state to the edge that ends the next step.

``ctl.eq_kick`` (``kick_e``) requests a kick of the equalizer bank
(Equalizer, section 6.3). It is registered with the other controls and is
KICK_NONE (0) except after a step in ACQ_CMA that holds a separation
decision of mixed outputs and in which the machine stays in ACQ_CMA. The
first such request of a stay in ACQ_CMA is KICK_REAL (1), and further
requests alternate between KICK_CPLX (2) and KICK_REAL. A request is high
for one step. A real kick moves the bank off the spike for a real mix such
as a rotation by pi/4, and a complex kick for a mix such as
[1, j; j, 1]/sqrt2, which the real kick leaves in place. A link whose
outputs are separated at every decision is never kicked, so its taps are
those of an equalizer without the test.

``agc_run`` and ``ted_run`` belong to the sample domain and change at a named
block. When a transition changes either of them, ``ctl.smp_target`` takes
``frm.sb.seq + LEAD_K`` of the transition step, ``ctl.smp_pend`` is set, and
``ctl.agc_run`` and ``ctl.ted_run`` show the requested values. A sample unit
applies them in the step in which ``ctl.smp_pend`` is high and the gearbox
starts block ``ctl.smp_target``, that is when ``form.step`` is high and
``seq_in(form.start_seq, form.start_cnt, ctl.smp_target)`` holds. dl_mon
clears ``ctl.smp_pend`` at the end of that cycle. A new request while one is
pending replaces it, so the earlier values are never applied. After either
reset ``ctl.agc_run`` is 1, ``ctl.ted_run`` is 0 and ``ctl.smp_pend`` is 0,
and the sample units load these values in their own reset.

Power Estimates
---------------

The estimator uses the 64 header symbols of each output in each superframe,
the symbols of a valid block (``frm.valid``) whose ``frm.ksb`` mark is
MARK_HEADER. dl_frame sets ``frm.valid`` only on released blocks
(Superframe Handling, Release), so no estimate takes a header that an
anchor decided before the frequency settled has turned. The known symbol is ``p = pI + j*pQ`` with
``pI = 1 - 2*known[0]`` and ``pQ = 1 - 2*known[1]``. For output ``q`` (0 for
X, 1 for Y) and its header symbols ``r = rI + j*rQ`` of ``frm.r`` the sums are
the following:

* ``C_q = sum(pI*rI + pQ*rQ)``, the sum of ``Re{r*conj(p)}`` (18-bit signed)
* ``E_q = sum(rI*rI + rQ*rQ)`` (26-bit unsigned)
* ``H_q``, the number of header symbols

All sums are exact. A block with ``frm.sf_start`` starts new sums. The
estimate closes at the first block of the superframe after which ``H_0`` and
``H_1`` are both at least 64, and it is used only if both equal 64. With
``a = C_q/128`` the fitted amplitude per dimension, the signal power is
``2*a^2`` and the noise power ``mean|r - a*p|^2 = E_q/64 - 2*a^2``. The
registers hold both with 8 fractional bits, which the following integer forms
give exactly:

* ``SIG_q = floor(C_q^2 / 32)``
* ``NOISE_q = floor((128*E_q - C_q^2) / 32)``

``128*E_q - C_q^2`` is never negative. EST_COUNT counts the estimates used.

Header symbols are QPSK points on the reference ring in every format, with
the mean power of the data symbols. ``SIG_q`` therefore estimates the data
power of every format, ``2^23`` (32,768 LSB² with 8 fractional bits) at the
reference power, and ``SIG_q / NOISE_q`` is the data SNR per symbol of the
format. No correction per format is applied.
The power registers and EST_COUNT change at the end of the step of block
``b + PWR_LAT``, where ``b`` is the block at which the estimate closed.

The noise variance candidate is the mean noise power of the two outputs in
LSB², rounded, saturated to 16 bits and at least 1:

``nv = max(1, min(65535, floor((128*E_0 - C_0^2 + 128*E_1 - C_1^2 + 2^13) / 2^14)))``

``ctl.nv`` shows ``nv_default`` until the first candidate is handed over
after a reset. A candidate is handed over at the end of the step of a valid
block with ``frm.sf_start``, when it was formed from an estimate that closed
at a block at least ``NV_LAT`` blocks earlier, and it is handed over once.
When several estimates qualify, the newest is handed over and the older ones
are dropped. dl_demap sees the new value from the block after the superframe
start. A
handover sets ERR_STATUS.NV_UPDATE and STATUS.NV_VALID.

The SNR test of a used estimate fails when ``snr_floor`` is not zero and, for
X or Y, ``SIG_q * 256 < snr_floor * NOISE_q``, so ``snr_floor`` is a linear
power ratio with 8 fractional bits. A failed test restarts the state machine
at the step of block ``b + SNR_LAT`` if it is then in ACQ_TRACK, where ``b``
is the block at which the estimate closed. The test uses the ``snr_floor``
of the step of block ``b``. A commit whose target is block ``b`` or later
therefore applies first to the next estimate, even when it takes effect
before the restart step. The latencies are given in the following table,
with ``TL = ceil(log2(SYMBOLS)/2)`` the depth of the adder tree.

.. list-table:: Estimator latencies in blocks
   :header-rows: 1
   :widths: 30 30 20 20

   * - Constant
     - Formula
     - Full build
     - Reduced build
   * - ``PWR_LAT``
     - ``4 + TL``
     - 7
     - 5
   * - ``NV_LAT``
     - ``6 + TL``
     - 9
     - 7
   * - ``SNR_LAT``
     - ``7 + TL``
     - 10
     - 8

Start-up Settings
-----------------

Dwells and timeouts count steps, and a step is a block of ``SYMBOLS``
symbols, so the same register value lasts eight times as many symbols in the
full build as in the reduced build. The acquisition target (frame lock and the
first valid LLR block within 2^17 symbols of reset, with 500 MHz of carrier
offset at 2.5 samples per symbol) is therefore a property of the full build,
where 2^17 symbols are 4,096 steps. The register reset values reach it for
QPSK. For 16QAM and 64QAM the dwells of ACQ_RDE and ACQ_FOE_DA are too long
for it, and their reset timeouts are zero, so a lock test that never passes
would hold the machine in that state. Software therefore starts the full build
with the following sequence:

1. Write CTRL.DP_RESET to 1.
2. Write the registers of the following table, and the format and frame
   registers of the link.
3. Write CTRL.DP_RESET to 0. Every unit leaves the reset with the written set,
   and the state machine starts in ACQ_AGC.
4. For 16QAM and 64QAM, once ERR_STATUS.TRACK is set, commit INGRESS.DC_SHIFT
   of 14 (Ingress, section 5). The shorter reset value lets the DC estimate
   settle within the acquisition and is kept until then. TRACK is set at the
   entry into ACQ_TRACK, so the commit takes effect within the release dwell,
   before the first superframe is released.

The settings of the sequence are given in the following table. Fields not
listed keep their reset values.

.. list-table:: Start-up settings of the full build
   :header-rows: 1
   :widths: 34 22 22 22

   * - Register, field
     - QPSK
     - 16QAM, 64QAM
     - Reset value
   * - ACQ_TIME[0] (ACQ_AGC) DWELL, TIMEOUT
     - 64, 1024
     - 64, 1024
     - 64, 4096
   * - ACQ_TIME[1] (ACQ_TIMING) DWELL, TIMEOUT
     - 256, 2048
     - 256, 2048
     - 256, 8192
   * - ACQ_TIME[2] (ACQ_CMA) DWELL, TIMEOUT
     - 1024, 2048
     - 1024, 2048
     - 1024, 0
   * - ACQ_TIME[3] (ACQ_RDE) DWELL, TIMEOUT
     - not used
     - 256, 2048
     - 1024, 0
   * - ACQ_TIME[4] (ACQ_FRAME) DWELL, TIMEOUT
     - 0, 4096
     - 0, 4096
     - 0, 16384
   * - ACQ_TIME[5] (ACQ_FOE_DA) DWELL, TIMEOUT
     - not used
     - 64, 2048
     - 256, 0
   * - ACQ_LOCK RDE_WINDOW
     - 8
     - 8
     - 8
   * - TED_LOOP KP_SHIFT, KI_SHIFT
     - 8, 14
     - 8, 14
     - 8, 14
   * - FOE_LOOP KP_SHIFT, KI_SHIFT
     - 10, 18
     - 12, 18
     - 10, 18
   * - ACQ_TIME[6] (ACQ_TRACK) DWELL
     - not used
     - 192
     - 0
   * - FOE_LOOP HDR_AVG
     - not used
     - 3 (see below)
     - 0
   * - SING EN
     - 0
     - 0
     - 0

A link whose outputs are separated at the third decision of ACQ_CMA
(step 771) leaves the state at its dwell, so kicks in steps 259 and 515 add
no step to the budget below. A kick in step 771 extends the state to 1,027
steps or more, and every further window that finds the outputs mixed adds
256 steps. The QPSK total of the budget leaves room for three such windows
and the 16QAM and 64QAM total for none. The timeout of 2,048 steps ends a stay that is still found
mixed after the decision in step 1,795 with a restart, and an acquisition
that needs such a restart exceeds the target. Every state of the
sequence has a timeout, so an offset or a sample clock outside the range of a
loop ends in a restart through ACQ_AGC and never in a wait without bound. The ACQ_FRAME timeout bounds a loss
of superframe lock in ACQ_TRACK in the same way. The restart stops the timing
loop, which clears its integrator (Timing recovery, section 5.1), and enters ACQ_CMA
again with ``ctl.eq_init``. FOE_LOOP.KP_SHIFT of 12 is the stable pilot gain
of the full build at the frame of the register defaults (Carrier recovery,
section 2.12). FOE_LOOP.HDR_AVG sums ``2^HDR_AVG`` headers into the coarse
estimate, so that its residual falls within the pull-in of the pilot loop
(Carrier recovery, section 2.12). Software programs the largest value, at
most 4, for which the headers span at most 512 steps
(``2^HDR_AVG * L / SYMBOLS <= 512``), a quarter of the ACQ_FOE_DA timeout.
This is 3 for the default frame of the full build and 4 for frames of at
most 1,024 symbols.

The release dwell of 192 steps holds the output of 16QAM and 64QAM while
DD-LMS converges after the entry into ACQ_TRACK, so the first superframe on
the port is demapped with settled taps. The dwell counts from every entry into
ACQ_TRACK, so it applies after every restart as well. QPSK keeps CMA in
tracking and is released at the entry. A dwell of 256 steps is the longest
that the budget below leaves room for.

The following table gives the worst-case budget of the sequence in steps of
the full build with the frame of the register defaults (``L`` = 2,048,
``Lb`` = 64). Frame lock takes up to two superframes to find and verify the
header and up to ``S/2`` = 16 alignment requests of about ``SHIFT_LEAD`` less
the 17 steps from the gearbox to the header search each (Superframe Handling,
Lock Controller), then up to one superframe to confirm. The timing loop starts
``LEAD_K`` = 84 steps after ACQ_TIMING is entered, inside its dwell.

.. list-table:: Acquisition budget of the full build in steps
   :header-rows: 1
   :widths: 46 27 27

   * - Part
     - QPSK
     - 16QAM, 64QAM
   * - Pipeline fill from the gearbox to dl_mon
     - 100
     - 100
   * - ACQ_AGC, ACQ_TIMING, ACQ_CMA dwells
     - 1,344
     - 1,344
   * - ACQ_RDE, one window of 256 steps
     - 0
     - 260
   * - ACQ_FRAME, search, verify, 16 requests, confirm, and for QPSK the
       settled-frequency tag
     - 1,700
     - 1,380
   * - ACQ_FOE_DA, 8 headers, load and pilot error filter
     - 0
     - 628
   * - Release dwell
     - 0
     - 192
   * - First released superframe start and output
     - 90
     - 90
   * - Total, steps
     - 3,234
     - 3,994
   * - Total, symbols (target 131,072)
     - 103,488
     - 127,808

For QPSK the tag of dl_foe, not the frame lock, sets the end of ACQ_FRAME
from 500 MHz at low SNR. The loop pulls in with an integral gain that falls
as ``1/U`` (Carrier Recovery, section 2.4), and the tag waits for a mean
detector error within ``2*B`` (section 2.14), so the QPSK column allows 1,700
steps from the entry into ACQ_FRAME for a pull-in from 500 MHz at Es/N0
10 dB. The 16QAM and 64QAM column assumes that the tag is set within the
release dwell (Carrier Recovery, section 2.14), and both columns assume that
the first superframe start at or after the entry into ACQ_TRACK, or after
the release dwell, carries a settled anchor. The budget is a
calculation from this specification. The target itself is
measured by the full-build acquisition test, and a reduced-build run shows
function only. With these settings the target applies to every superframe that
FRAME allows, at 2.0 to 2.5 samples per symbol and every offset up to
500 MHz. The singularity guard is off in the sequence (SING.EN at its reset
value 0), and with it the full-build acquisition rows at a real rotation of
the polarization by pi/4 (``make targets``) meet the target for QPSK, 16QAM
and 64QAM at both signs of the offset. The known issues list the cases
measured to miss it.

Counters and Status Bits
------------------------

The event inputs of ``stat`` are one-cycle pulses, and each cycle in which
one is high counts once and sets its sticky bit, whether or not a step is
taken. The counters and sticky bits are listed with their sources in the
following table.

.. list-table:: Event sources
   :header-rows: 1
   :widths: 30 25 45

   * - Source
     - Counter
     - ERR_STATUS bit
   * - ``stat.eb_slip``
     - CNT_SLIP.EB_SLIP, and CNT_SHIFT.SLIP_SYMS by ``stat.eb_slip_syms``
     - EB_SLIP
   * - ``stat.frame_hdr_seen``
     - CNT_HDR.HDR_SEEN
     - none
   * - ``stat.frame_hdr_miss``
     - CNT_HDR.HDR_MISS
     - none
   * - ``stat.shift_done``
     - CNT_SHIFT.SHIFT_DONE
     - none
   * - ``stat.fifo_drop``
     - CNT_SLIP.FIFO_DROP
     - FIFO_DROP
   * - ``stat.ted_clamp``
     - none
     - TED_CLAMP
   * - ``stat.foe_clamp``
     - none
     - FOE_CLAMP
   * - ``stat.frame_loss``
     - CNT_LOCK.LOSS
     - FRAME_LOSS
   * - Lock lapse in ACQ_TRACK
     - CNT_LOCK.LOSS
     - FRAME_LOSS
   * - ``stat.frame_cslip[p]``
     - CNT_ACQ.CYCLE_SLIP by the number of bits set, CNT_CSLIP.X for ``p = 0``
       and CNT_CSLIP.Y for ``p = 1``
     - CYCLE_SLIP
   * - ``stat.sing_event``
     - CNT_EQ.SING
     - SING
   * - ``stat.cent_shift``
     - CNT_EQ.CENT_SHIFT
     - CENT_SHIFT
   * - Entry into ACQ_TRACK
     - CNT_LOCK.LOCK
     - TRACK
   * - Restart
     - CNT_ACQ.RESTART
     - ACQ_RESTART and its cause
   * - dl_csr events
     - none
     - SNAP_DONE to COMMIT_DONE
   * - Noise variance handover
     - none
     - NV_UPDATE

A counter saturates at 0xFFFF and is cleared by CTRL.CNT_CLEAR. SLIP_SYMS
adds ``stat.eb_slip_syms`` in each cycle with ``stat.eb_slip`` and saturates
in the same way. CNT_CLEAR wins over a count in the same cycle. A sticky bit
is cleared by a write of 1, and
an event in the same cycle wins. ``irq`` is a register, high from the cycle
after a sticky bit and its mask bit are both 1 until the cycle after either
is cleared.

Clock Gating
------------

The estimator registers and the counters load only on a step or an event,
so their clocks are gated. The gated banks are listed in the following table.

.. list-table:: Gated banks of dl_mon
   :header-rows: 1
   :widths: 22 38 40

   * - Module
     - Bank
     - Gate enable
   * - dl_mon_snr
     - Per-symbol correlation, squares and masked terms
     - Step
   * - dl_mon_sum
     - Adder tree registers
     - Step
   * - dl_mon_snr
     - Superframe accumulators and close flags
     - Step, or the datapath reset held
   * - dl_mon_snr
     - Final sums
     - Step that closes a superframe
   * - dl_mon_snr
     - Correlation squares and energies of the close
     - Step one after the close
   * - dl_mon_snr
     - Noise sum
     - Step two after the close
   * - dl_mon_snr
     - Power registers and estimate count
     - Step two after the close outside a datapath reset, or ``rst_n`` low
   * - dl_mon_snr
     - Floor products
     - Step three after the close
   * - dl_mon_events
     - Counters
     - A count of 1 on any counter, a clear, or ``rst_n`` low

Each gate is a dl_clkgate instance, as described for the equalizer (Equalizer, Clock gating). A bank with a reset has its gate enabled while its reset is asserted, so the synchronous reset still reaches it. The state machine, the lock tests, the sticky bits and ``irq`` run on
``clk``.
