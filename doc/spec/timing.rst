===============
Timing recovery
===============

dl_ted closes the timing loop of the sample domain. It forms the Gardner error
from the interpolants of every sample step, filters it with a PI loop filter,
and runs the timing NCO that tells dl_interp where each interpolant lies in the
input block. Interpolants alternate between on-time and midpoint strobes, so
every symbol is a pair. The NCO covers a step S of 0.99 to 1.2549 input
samples per interpolant (1.98 to 2.51 samples per symbol), which holds 2.0 to
2.5 samples per symbol with the sample clock 100 ppm off and room for the
overshoot of the loop during pull-in.

1 Ports
=======

The unit connects to its neighbours as listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Port
     - Type
     - Use
   * - ``clk``
     - input
     - Clock.
   * - ``rst_n``
     - input
     - Synchronous active-low datapath reset.
   * - ``itp``
     - ``dl_itp_if.dst``
     - Compacted interpolants of each sample step from dl_interp.
   * - ``nco``
     - ``dl_nco_if.src``
     - Interpolant positions and lock metric to dl_interp.
   * - ``form``
     - ``dl_form_if.smp``
     - Block starts of the gearbox, for named-block settings.
   * - ``cfg_if``
     - ``dl_cfg_if.unit``
     - Committed configuration and its target block.
   * - ``ctl``
     - ``dl_ctl_if.smp``
     - Acquisition control ``ted_run`` and its target block.
   * - ``stat``
     - ``dl_stat_if.ted``
     - Clamp flag and lock metric.

2 Settings
==========

The unit keeps its own active copy of the sample-domain settings and of
``ted_run``. Both load at reset and change at the end of a sample step in which
the gearbox starts the target block, by the same rule as in dl_ingress (Ingress,
section 4). The loop filter and the nominal step of step i use the values that
are active in step i. The following table lists the fields used.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Field
     - Width
     - Use
   * - ``sps``
     - 16
     - Nominal samples per symbol, U2.14.
   * - ``ted_kp_shift``
     - 5
     - Proportional shift.
   * - ``ted_ki_shift``
     - 5
     - Integral shift.
   * - ``ted_freeze``
     - 1
     - Hold the integrator and zero the proportional term.

3 Timing NCO
============

3.1 Window contract
-------------------

In the sample step in which dl_interp takes input block k, it holds the window
w[i] = x[k·LANES - 5 + i], i = 0..LANES+4, where x is the stream of ingress
output samples and x[j] = 0 for j < 0. The NCO describes, for the same block k,
every interpolant instant t (in input samples) with floor(t) in
[k·LANES - 2, k·LANES + LANES - 3]. The interpolant for t uses
x[floor(t)-3 .. floor(t)+2] and is the signal one input sample before t
(Interpolator, section 2.1). The NCO fields are registers that load in the same
sample step as the ingress output register, so the fields presented in a cycle
belong to the block presented on ``dl_smp_if`` in that cycle.

3.2 Recurrence
--------------

The NCO keeps the residual r, an unsigned 26-bit number with 24 fractional bits
(U2.24). For block k it is the position of the first instant relative to
k·LANES - 2. The step S is unsigned U1.24 and is the value of section 5 that
applies to the step in which the fields are loaded. After reset r = 2.0 (the
first instant is t = 0) and ``on_time`` = 1. For block k with residual r and
step S

.. code-block:: text

   c        = min { c in [CNT_LO, CNT_HI] : r + c·S - LANES·2^24 >= 0 },  CNT_HI if none
   r_next   = r + c·S - LANES·2^24
   τ_m      = r + m·S                                    (m = 0..c-1)
   base[m]  = τ_m >> 24
   mu[m]    = (τ_m >> 14) & 1023
   count    = c
   on_time  = on_time of block k-1 XOR (count of block k-1 & 1)

Lanes m >= c carry base = 0 and mu = 0. All products c·S are exact. The bounds
are CNT_LO = floor(4·LANES/5) - 1 and CNT_HI = LANES + 2. Because r <= 2 and
S_MIN <= S <= S_MAX (section 5), the count lies within CNT_LO..LANES+1, every
base lies within 0..LANES-1, and base[m] lies within the select range of lane m
(Interpolator, section 2.3). The following table gives the
bounds per build.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Build
     - LANES
     - CNT_LO
     - CNT_HI
   * - Full
     - 64
     - 50
     - 66
   * - Reduced
     - 8
     - 5
     - 10
   * - Formal
     - 4
     - 2
     - 6

3.3 Start after reset
---------------------

Sample step 1 is the first step after reset, and input block 0 reaches the
ingress output register in step LAT_INGRESS = 14. In steps 1 to 13 the NCO
fields load the idle values (count = 0, ``on_time`` = 1, base = mu = 0) and r
holds. These are also the reset values, so the zero blocks that the ingress
pipeline presents after a reset carry no interpolant. From step 14 on, the
fields loaded in step k + 14 describe block k, so the interpolated stream starts
with an on-time strobe at x[0].

4 Gardner detector
==================

For every sample step j the detector reads ``itp.count`` (c), ``itp.on_time``
and the lanes 0..c-1 of both polarizations. Per polarization it extends the
lanes with the last two interpolants of earlier steps, e[-2] and e[-1], which
are zero after reset and are replaced at every step by e[c-2] and e[c-1] of the
extended sequence (they hold when c = 0). Lane m is on-time when m is even and
``itp.on_time`` = 1, or m is odd and ``itp.on_time`` = 0. For every on-time lane
m < c

.. code-block:: text

   d    = e[m-2] - e[m]                          (11-bit complex)
   g_m  = d.re·e[m-1].re + d.im·e[m-1].im

and the error of the step is E = sum of g_m over both polarizations and every
on-time lane m < c, a signed 28-bit number that cannot overflow. A positive E
means that the strobes are early.

5 Loop filter
=============

The loop filter runs in every sample step. The error is scaled by 2^G with
G = 15 - 2·log2(LANES) (3 in the full build, 9 in the reduced build, 11 in the
formal build), which keeps the phase correction per step independent of the
build for a given shift. The registers of the loop are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 14 26 16 44

   * - Register
     - Format
     - Reset
     - Use
   * - P
     - signed 26 bits, LSB 2^-24
     - 0
     - Proportional term.
   * - D
     - signed, LSB 2^-32
     - 0
     - Integrator increment.
   * - I
     - signed 31 bits, LSB 2^-32
     - 0
     - Integrator.
   * - S_raw
     - signed 30 bits, LSB 2^-24
     - 2^24
     - Step before the clip.
   * - S
     - unsigned 25 bits, LSB 2^-24
     - 2^24
     - Step used by the NCO.
   * - hi, lo
     - 1 bit each
     - 0
     - Step clipped at S_MAX or at S_MIN. ``stat.ted_clamp`` is hi OR lo.

In the equations below, X(k) is the value that register X loads at the end of
sample step k, and X(0) is its reset value. E(j) is the error of the
interpolants presented on ``itp`` in step j (section 4), with E(j) = 0 for
j < 1. The settings sps, kp (``ted_kp_shift``), ki (``ted_ki_shift``) and run are
the values active during step k.

.. code-block:: text

   run      = active ted_run AND NOT ted_freeze
   P(k)     = run ? sat26((E(k-7)·2^G) >>> kp) : 0
   D(k)     = run ? (E(k-7)·2^(G+8)) >>> ki : 0
   hold(k)  = (hi(k-1) AND D(k-1) > 0)  OR  (lo(k-1) AND D(k-1) < 0)
   I(k)     = NOT active ted_run ? 0 : hold(k) ? I(k-1) : sat31(I(k-1) + D(k-1))
   S_raw(k) = sps·512 + P(k-2) + (I(k-1) >>> 8)
   S(k)     = clip(S_raw(k-1), S_MIN, S_MAX)
   hi(k)    = S_raw(k-1) > S_MAX
   lo(k)    = S_raw(k-1) < S_MIN

S_MIN is 16609444 (0.99·2^24 rounded up) and S_MAX is 21053440
(1.25·2^24 + 5·2^14, about 1.25488). Because S_raw and S reset to 2^24, no clamp
is reported after a reset unless the nominal step itself is out of range.

The NCO fields loaded in step k (k >= 14) use S(k-3). An error E(j) therefore
moves P in step j+7, I in step j+8, S_raw in step j+9 and S in step j+10, and
first acts on the NCO fields loaded in step j+13. Together with the six steps
of dl_interp from ``nco`` to ``itp`` the loop delay is 19 sample steps.

5.1 Loop at its limit
---------------------

When the sample clock lies outside the range of the NCO, the loop drives
S_raw past S_MIN or S_MAX. S is then clipped, ``stat.ted_clamp`` is high in
every step in which hi or lo is set, and dl_mon sets ERR_STATUS.TED_CLAMP,
which raises ``irq`` when IRQ_MASK.TED_CLAMP is set. The integrator holds while
its increment points further past the limit (``hold`` above), so it never winds
up, and it follows the error again in the first step in which the error turns
back. The loop settles nowhere inside the range, so the lock metric of
section 6 stays high and ACQ_TIMING ends by its timeout (Monitor, section on
the acquisition state machine). The restart takes ``ted_run`` low in ACQ_AGC,
which clears the integrator, so the next attempt starts at the nominal step and
not at the limit. A freeze holds the integrator and does not clear it.

S_MAX leaves the lane select of dl_interp (Interpolator, section 2.3) inside
its range. From reset r is 2.0, and later r lies below S, so ``base[m]`` is at
most ``floor(2 + m·S)``. That stays inside the select range of every lane of
every build while S is below 1.2553.

5.2 Gains
---------

The loop is designed for kp = 8 and ki = 14 at 2.0 samples per symbol and an
AGC target of 4096. Smaller shifts raise the loop gain, and kp = 6 is already
unstable at that target. Larger shifts give a quieter loop.

6 Lock metric and status
========================

The lock metric is a filtered magnitude of the error, where a low value means a
steady loop. The magnitude A is unsigned 16 bits and the filter F is an
unsigned 16-bit register reset to 65535. With the notation of section 5 and
c(j) the ``itp.count`` of step j (0 for j < 1),

.. code-block:: text

   A(k)   = min(|E(k-7)| >> (log2(LANES) + 2), 65535)
   F(k)   = c(k-8) > 0 ? F(k-1) + ((A(k-1) - F(k-1)) >>> 4) : F(k-1)
   lock   = min(F >> 4, 255)

The metric is a direct function of F, so the lock presented after step k is
min(F(k) >> 4, 255). The following table lists the status fields of the unit.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Meaning
   * - ``nco.lock``, ``stat.ted_lock``
     - Lock metric (8 bits).
   * - ``stat.ted_clamp``
     - clamp(k) of section 5 after step k. It holds between steps.

7 Clock gating
==============

The detector stages load only on the step, so their clock is gated. The
gated bank is listed in the following table.

.. list-table:: Gated banks of dl_ted
   :header-rows: 1
   :widths: 22 38 40

   * - Module
     - Bank
     - Gate enable
   * - dl_ted_detect
     - Detector stages T1 to T7 and the interpolant history
     - Step, or ``rst_n`` low

Each gate is a dl_clkgate instance, as described for the equalizer (Equalizer, Clock gating). A bank with a reset has its gate enabled while its reset is asserted, so the synchronous reset still reaches it. The loop filter and the NCO are narrow and run on ``clk``.
