..
   =============================================================================
   carrier.rst : frequency and phase recovery, dl_foe and dl_cpr
   =============================================================================

================
Carrier recovery
================

Carrier recovery is made of two symbol-domain units. dl_foe removes the
frequency offset with a PI loop and a per-symbol NCO, driven by a blind
fourth-power detector for QPSK and by a data-aided detector on the header and
pilots for 16QAM and 64QAM, and attaches the known-symbol sideband of the
superframe. dl_cpr removes
the remaining phase with a Viterbi-Viterbi estimate (QPSK) or a blind phase
search (16QAM and 64QAM) over a sliding window, unwraps it in quarter turns
and decides every symbol on the grid of the format. Both units take one block
of ``SYMBOLS`` symbols per polarization in every symbol step and hold their
state between steps.

Notation used in this section:

* ``S = SYMBOLS`` (32 in the full build, 4 in the reduced build).
* ``round(v, k)`` is ``(v + 2^(k-1)) >>> k`` (ties toward plus infinity), and
  ``sat_w(v)`` clips ``v`` to the signed ``w``-bit range.
* A phase is an unsigned 16-bit fraction of a turn. Phase sums wrap modulo
  2\ :sup:`16`. ``signed16(p)`` reads a 16-bit phase as two's complement.
* Block ``b`` is the ``b``-th block on the unit input after the datapath
  reset, counted from 1. Symbol ``n`` of the stream is lane ``n mod S`` of
  block ``n div S + 1``.
* Lane 0 is the earliest symbol of a block. Polarization 0 is X.

1 Shared Arithmetic
===================

1.1 Sine and cosine table
-------------------------

Both units rotate symbols with one table. A phase ``p`` is rounded to a 10-bit
index ``k = ((p + 32) >> 6) mod 1024``. With ``q = k[9:8]`` and
``m = k[7:0]`` the table gives ``c0 = Q[m]`` and ``s0 = Q[256 - m]``, where

``Q[i] = floor(1024 * cos(2*pi*i/1024) + 0.5)``, for ``i = 0 .. 256``.

The cosine and sine of ``p`` are then taken from the quadrant as in the
following table. Both are 12-bit signed values with 1.0 at 1024.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - ``q``
     - cosine ``c``
     - sine ``s``
   * - 0
     - ``c0``
     - ``s0``
   * - 1
     - ``-s0``
     - ``c0``
   * - 2
     - ``-c0``
     - ``-s0``
   * - 3
     - ``s0``
     - ``-c0``

1.2 Derotation
--------------

A symbol ``x`` (10-bit I and Q) is rotated by ``-p`` with the table values of
``p``:

* ``re = sat_10(round(x.re*c + x.im*s, 10))``
* ``im = sat_10(round(x.im*c - x.re*s, 10))``

1.3 Vector angle
----------------

The angle of a vector ``(X, Y)`` of signed integers is found by a pipelined
CORDIC in vectoring mode. The steps are exact integer operations.

1. Normalization. Let ``u`` be ``X`` with every bit inverted when ``X`` is
   negative, ``v`` likewise for ``Y``, and ``b`` the bit length of
   ``u | v`` (0 when it is zero). When ``b > 16`` both parts are shifted,
   ``X = X >>> (b - 16)`` and ``Y = Y >>> (b - 16)``.
2. Half-turn fold. When ``X < 0`` the vector is negated and the angle starts
   at ``a = 32768``. Otherwise ``a = 0``.
3. Iterations ``i = 0 .. 13``, using the values of ``X`` and ``Y`` before the
   iteration on both right-hand sides. When ``Y >= 0``:
   ``X = X + (Y >>> i)``, ``Y = Y - (X >>> i)``, ``a = a + T[i]``.
   Otherwise ``X = X - (Y >>> i)``, ``Y = Y + (X >>> i)``, ``a = a - T[i]``.
4. The angle is ``A = a mod 65536``.

``T[i] = floor(65536 * atan(2^-i) / (2*pi) + 0.5)``, which gives 8192, 4836,
2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1. The internal words are
wide enough that no step overflows. The CORDIC is nine register stages deep:
the normalization shift, the shift and fold, and seven stages of two
iterations.

1.4 Constellation grid
----------------------

Every format places its data symbols on a square grid with ``L`` levels per
rail, scaled so that the mean data power at the equalizer output is one
reference power for every format,

``P_ref = 32768`` LSB\ :sup:`2` per complex symbol.

The ideal levels are the odd multiples of a step ``G``,
``(2*i - L + 1)*G`` for the level index ``i = 0 .. L-1``, with the mean power
``2*(L*L - 1)*G*G/3`` equal to ``P_ref``. The steps are given in the
following table. The value 3 of ``fmt`` is treated as QPSK everywhere.

.. list-table::
   :header-rows: 1
   :widths: 20 10 30 40

   * - Format (``fmt``)
     - ``L``
     - ``G``
     - Mean power
   * - QPSK (0)
     - 2
     - 128
     - ``2*G*G``
   * - 16QAM (1)
     - 4
     - ``sqrt(P_ref/10)`` = 57.243
     - ``10*G*G``
   * - 64QAM (2)
     - 8
     - ``sqrt(P_ref/42)`` = 27.932
     - ``42*G*G``

The hardware uses the levels as integer constants at two scales, the full
scale of the symbols ``r`` (section 3.6 and the equalizer error) and the
quarter scale of the blind phase search (section 3.3). At each scale the
integer level is the ideal level at that scale rounded to the nearest
integer, ``floor(x + 1/2)``. The decision threshold ``T[k]``, for
``k = 1 .. L-1``, is the mean of the integer levels ``k-1`` and ``k``
rounded up. The decision on a rail value ``v`` is the level index

``i = `` the number of thresholds ``T[k]`` with ``v >= T[k]``,

so a value is decided to the nearest integer level, a value exactly on a
threshold to the upper level, and a value beyond an outer level to that
level. The levels and thresholds at full scale are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Format
     - Levels, ``i = 0 .. L-1``
     - Thresholds ``T[1] .. T[L-1]``
   * - QPSK
     - -128, 128
     - 0
   * - 16QAM
     - -172, -57, 57, 172
     - -114, 0, 115
   * - 64QAM
     - -196, -140, -84, -28, 28, 84, 140, 196
     - -168, -112, -56, 0, 56, 112, 168

The levels and thresholds at quarter scale (ideal level divided by 4) are
given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Format
     - Levels, ``i = 0 .. L-1``
     - Thresholds ``T[1] .. T[L-1]``
   * - QPSK
     - -32, 32
     - 0
   * - 16QAM
     - -43, -14, 14, 43
     - -28, 0, 29
   * - 64QAM
     - -49, -35, -21, -7, 7, 21, 35, 49
     - -42, -28, -14, 0, 14, 28, 42

QPSK keeps the levels of the first release, so every QPSK decision is
unchanged. The grid spacings are constants, so a decision is a set of
comparisons with constant thresholds and no division.

Header and pilot symbols are QPSK points on the reference ring in every
format. A known symbol ``q`` (2 bits) is sent as ``(a, b)`` with
``a = -128`` when ``q[0]`` is set and 128 otherwise, and ``b`` likewise
from ``q[1]``, so its power is ``P_ref`` and the mean power of a superframe
equals its data power for every format, length and pilot period. A symbol
whose ``ksb`` mark is ``MARK_HEADER`` or ``MARK_PILOT`` is a known symbol.
Every mark is ``MARK_DATA`` before the first mapping (section 2.6), so
before frame lock every symbol is treated as data.

The phase recovery and the equalizer error use the reference point of a
known symbol in place of the grid decision (sections 3.3 and the equalizer
error). The reference point of a known symbol ``x`` is the QPSK decision on
the reference ring, ``(s(x.re), s(x.im))`` with ``s(v) = 128`` when
``v >= 0`` and -128 otherwise, at full scale, and 32 in place of 128 at
quarter scale. Its quadrant is taken from the symbol and not from
``known``, because the output of dl_cpr still carries a quarter-turn
ambiguity per output that dl_frame removes only downstream. At the target
SNR of 16QAM (Es/N0 16.5 dB) a known symbol is decided into the wrong
quadrant with a probability of 2.3e-11, and less often for 64QAM. For QPSK
the reference point is the grid decision itself.

2 dl_foe
========

2.1 Ports
---------

The unit connects as listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Port
     - Type
     - Use
   * - ``clk``
     - input
     - Clock.
   * - ``rst_n``
     - input
     - Synchronous active-low datapath reset.
   * - ``in``
     - ``dl_sym_if.dst``
     - Equalizer output ``y`` and block sideband. ``in.step`` steps the unit.
   * - ``out``
     - ``dl_ksym_if.src``
     - Derotated symbols, sideband, known-symbol sideband ``ksb`` and the
       applied NCO phase ``foe_phase``.
   * - ``map``
     - ``dl_map_if.foe``
     - Superframe mapping per output from dl_frame.
   * - ``pilot``
     - ``dl_pilot_if.foe``
     - Pilot sequence banks, and ``foe_bank``, the bank in use.
   * - ``cfg_if``
     - ``dl_cfg_if.unit``
     - Committed configuration and its target block.
   * - ``ctl``
     - ``dl_ctl_if.sym``
     - ``foe_run`` from dl_mon.
   * - ``stat``
     - ``dl_stat_if.foe``
     - ``foe_clamp``, ``foe_freq``, ``foe_loaded``, ``foe_perr`` and
       ``foe_final``.

2.2 Settings
------------

The unit keeps its own active configuration, loaded at reset and replaced at
the end of the step in which live block ``cfg_if.target`` is on ``in`` while
``cfg_if.pend`` is set. The new values therefore apply from the target block
on. The following table lists the fields used.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Width
     - Use
   * - ``foe_kp_shift``
     - 5
     - Proportional shift ``kp``. Must be at least 1, because the loop is
       unstable at 0.
   * - ``foe_ki_shift``
     - 5
     - Integral shift ``ki``.
   * - ``foe_freeze``
     - 1
     - Hold the loop.
   * - ``pilot_bank``
     - 1
     - Pilot bank read for the known symbols.
   * - ``pilot_period``
     - 8
     - Pilot period ``P``, 16 to 128.
   * - ``pilot_groups``
     - 8
     - Pilot groups ``M``, 1 to 128, with ``L = 64 + M*P`` at most 8192.
   * - ``foe_hdr_avg``
     - 3
     - Headers summed by the coarse estimate, ``K = 2^min(foe_hdr_avg, 4)``
       (section 2.11).
   * - ``foe_lock_len``
     - 3
     - Window of the frequency-lock test, ``C = 2^(foe_lock_len + 5)``
       updates (section 2.14).
   * - ``foe_lock_th``
     - 3
     - Bound of the frequency-lock test, ``B = 2^foe_lock_th`` in
       2\ :sup:`-16` turn per symbol (section 2.14).

2.3 Frequency detector
----------------------

The detector works on the input symbols ``y`` of block ``b`` before
derotation. For each polarization and lane ``n`` it forms the product with the
symbol two places earlier in the same polarization, which for lanes 0 and 1 is
lane ``S-2`` or ``S-1`` of the previous block (zero after a void block, whose
symbols are replaced by zero at the input):

``d = y[n] * conj(y[n-2])``, exact (21-bit parts).

Symbols two apart turn by twice the offset against the same noise as
neighbours, which halves the standard deviation of the estimate. The price is
half the unambiguous range, which is 1/16 turn per symbol (section 2.4).

Each product is normalized to a 12-bit magnitude so that the detector does not
depend on the signal level. With ``u`` and ``v`` the parts of ``d`` with their
bits inverted when negative, and ``b`` the bit length of ``u | v``, the
normalized product is ``dn = d >>> (b - 12)`` when ``b > 12`` and
``dn = d << (12 - b)`` otherwise (13-bit parts). With ``m = p*p + q*q`` for
``dn = p + jq``,

* ``h = 1`` when ``m >= 2^24`` and ``h = 0`` otherwise,
* ``s = round(dn^2, 12 + 2*h)`` (complex square, 13-bit parts),
* ``k`` is the number of the values 5931642, 8388608 and 11863283 that are
  at most ``m >> (2*h)``,
* ``z = round(s^2, 10 + k)`` (13-bit parts),

where the complex square of ``a + jb`` is ``(a*a - b*b) + j(2*a*b)``. Over
every 13-bit ``dn`` the parts of ``s`` lie within ±4095, their sum and
difference within ±5793, and the parts of ``z`` within ±2048. The
bit length alone leaves ``|dn|`` between 2\ :sup:`11` and 2\ :sup:`12.5`
depending on the angle of ``d``, and after the fourth power this weights the
products by angle, which biases ``A_b`` at low SNR. The extra halving above
``m = 2^24`` limits ``|dn|`` to [2\ :sup:`11`, 2\ :sup:`12`) by magnitude
alone, so the weight of a product no longer depends on its angle. The three
values are 2\ :sup:`22.5`, 2\ :sup:`23` and 2\ :sup:`23.5` rounded, so
``k`` places ``m`` within its octave in half-octave steps and ``|z|`` lies
between 2\ :sup:`10` and 2\ :sup:`11` for every product. Without ``k`` the
weight of a product would range from 1 to 16 with the magnitude of ``d``,
which adds noise to the estimate.

The sum ``Z_b`` of ``z`` over both polarizations and all lanes (23-bit parts)
is averaged as a vector,

``V_b = V_{b-1} - (V_{b-1} >>> 4) + Z_b`` (27-bit parts, reset 0),

for live blocks, and ``V`` holds for void blocks. The vector angle
(section 1.3) of ``V_b`` gives ``A_b``. The angle of a single block sum is heavy-tailed
at low SNR, and averaging the vectors before the angle is taken removes the
tails, which no averaging of angles in the loop does. For a QPSK signal with a
frequency offset of ``f`` turns per symbol, ``A_b`` is close to ``8f`` (modulo
one turn).

2.4 Loop filter
---------------

The detector measures the input before derotation, and the error is formed
against the loop's own frequency in the phase domain. The loop delay therefore
does not enter the loop dynamics. The loop state is given in the following
table. All of it is reset to zero.

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Register
     - Format
     - Meaning
   * - ``I``
     - S16.16
     - Integrator.
   * - ``W``
     - S16.16
     - Frequency word.
   * - ``F``
     - S16
     - ``W >>> 16``, NCO frequency in 2\ :sup:`-16` turn per symbol.
   * - ``U``
     - U31
     - Number of updates made, held once it reaches 2\ :sup:`30`.

The update from block ``b`` is

* ``e = signed16(A_b - 8*F') >>> 3`` (13-bit range),
* ``g = min(ki, max(6, bitlength(U) - 1))``, with ``U`` before this update,
* ``ei = (e << 16) >>> g`` and ``ep = (e << 16) >>> kp``,
* ``I = clip(I + ei)``, ``W = clip(I_old + ei + ep)`` and ``U = U + 1``,

where ``F'`` is the frequency after the update from block ``b-2`` and
``I_old`` is the integrator before this update. ``clip`` limits to
``[-4095*65536, 4095*65536]``, so ``|F| <= 4095``, just under 1/16 turn per
symbol, which is the range in which the detector is unambiguous
(``|8f| < 1/2``). At the slowest symbol rate of the full build
(9.216 GBd at 2.5 samples per symbol) an offset of 500 MHz is 0.054 turn per
symbol (3,556 units), which is inside that range.

The integral shift ``g`` is 6 for the first 128 updates, 7 for the next 128,
8 for the next 256, and so on up to ``ki``. Until it reaches ``ki`` the
integral gain ``2^-g`` lies between ``1/U`` and ``2/U``, so the integrator
stays close to the running mean of the detector and the offset at the start
decays at least as fast as ``1/U``. Half that gain, as a shift of the full
bit length gives, would leave an offset that decays only with the square root
of ``U``, and a fixed integral shift would need several times
2\ :sup:`ki` updates. After ``2^ki`` updates the loop
runs with the programmed gains, and ``kp`` sets how much detector noise
reaches ``F`` directly.

In every step in which ``ctl.foe_run`` is low, the loop state is cleared at
the end of the step: ``I``, ``W`` and ``U`` to zero, ``N`` to zero and ``E``
to 524287 (section 2.12), together with the header collection of
section 2.11 and the tag and lock test of section 2.14, and
``stat.foe_clamp`` is cleared. dl_mon holds ``foe_run``
low from the restart of acquisition until ACQ_FRAME, so every acquisition
attempt starts from the state of reset. ``V``, the NCO phase and the
position counters are not cleared.

The update from block ``b`` is made only when block ``b`` is live
(section 2.8), its format is QPSK (``fmt`` 0 or 3), ``foe_freeze`` of the
active configuration of block ``b`` is clear, and ``ctl.foe_run`` is high in
the step in which the update is made, which is the step in which block
``b + 23`` is on ``in``. ``kp`` and ``ki`` are those of block ``b``. A
data-aided load or pilot update due in the same step displaces this update,
whether or not ``N`` and ``ctl.foe_run`` then let it be made. A load is due
from a live 16QAM or 64QAM block with ``foe_freeze`` clear that holds a
completion (section 2.11), and a pilot update from such a block that holds
no completion, has a pilot on output 0 and meets the condition on ``N`` of
section 2.12. Otherwise ``I``, ``W``, ``U`` and the status hold. The format
and every other setting of a block are those of its own active configuration.

2.5 NCO and derotation
----------------------

The NCO phase of lane ``n`` of block ``b`` is ``theta_b[n] = phi_b + n*w_b``,
with ``phi_{b+1} = phi_b + S*w_b`` and ``phi_1 = 0``, all modulo 2\ :sup:`16`.
``w_b`` is the frequency ``F`` after the updates from all blocks up to
``b - 25`` (zero before any update). Both polarizations of lane ``n`` are
derotated by ``theta_b[n]`` (section 1.2), and ``theta_b[n]`` itself is
presented as ``foe_phase[n]``.

2.6 Known-symbol sideband
-------------------------

The superframe is a header of 64 symbols per polarization followed by ``M``
groups of ``P`` symbols, each group starting with one pilot. Position ``j`` in
``0 .. L-1`` is header symbol ``j`` when ``j < 64``, pilot ``(j-64)/P`` when
``(j-64) mod P = 0``, and data otherwise.

dl_frame publishes on ``map`` which header sequence (``hdr_sel[o]``, 0 for X)
output ``o`` carries and the superframe position ``pos[o]`` of lane 0 of block
``target`` of that output. The mapping is taken in the step in which live
block ``map.target`` is on ``in`` while ``map.valid`` is set, unless the same
target was already taken. ``map.valid``, ``target``, ``pos`` and ``hdr_sel`` must be
steady in that step and the three steps before it, because the pilot count of
the first block is found by a three-stage shift-and-subtract division. From
the mapped block on, lane 0 of output ``o`` is at position ``pos[o]`` and
lane ``i`` at ``(pos[o] + i) mod L``. The position of lane 0 advances by ``S``
per block, modulo the ``L`` of the block before. A mapping stays in force when
``map.valid`` falls and is replaced only by the next mapping taken.

A change of ``P`` or ``M`` in the active configuration keeps the mapping only
when lane 0 of the block of the change lies in the header on both outputs
(position below 64), including a mapping taken at that block. Position,
pilot phase and pilot count are then the same under both structures. At any
other block the change drops the mapping, because the position counters still
follow the old structure. From that block on every mark is ``MARK_DATA``
until the next mapping is taken. In tracking a commit lands at a superframe
start (Register Interface, Shadow Commit), so the mapping is kept there.

Each symbol of each output carries ``ksb = {mark, known}``. While no mapping
is in force every mark is ``MARK_DATA`` and ``known`` is 0. Otherwise the
mark follows the position, ``known`` is the symbol of the sequence of
``hdr_sel[o]`` for headers and pilots, and 0 for data.

The pilot banks are read at one point of the pipeline, in the step after the
block enters the unit, from bank ``pilot_bank`` of the active configuration of
that block. ``pilot.foe_bank`` shows the bank read by that stage. Once it has
changed, no later read uses the other bank. The bank layout is given in the
following table (2 bits per symbol).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Content
     - Bits
     - Index range
   * - X header symbol ``i``
     - ``[2*i +: 2]``
     - ``i = 0 .. 63``
   * - Y header symbol ``i``
     - ``[128 + 2*i +: 2]``
     - ``i = 0 .. 63``
   * - X pilot ``k``
     - ``[256 + 2*k +: 2]``
     - ``k = 0 .. 127``
   * - Y pilot ``k``
     - ``[512 + 2*k +: 2]``
     - ``k = 0 .. 127``

A 2-bit known symbol ``q`` is the QPSK point on the reference ring with I
negative when ``q[0]`` is set and Q negative when ``q[1]`` is set, 128 per
rail at the equalizer output in every format (section 1.4).

2.7 Pipeline and latency
------------------------

The latency is exactly ``LAT_FOE = 4`` steps. When block ``b`` is on ``in``
in step ``t``, its derotated symbols, ``foe_phase``, ``ksb`` and ``sb`` are
on ``out`` in step ``t + 4``. Every field of ``sb`` passes unchanged except
``fo_final``, which dl_foe replaces by the tag of section 2.14. The output
registers hold between steps. Stage ``k`` holds the block in step ``t + k``, as listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Content
   * - 1
     - Input symbols, NCO phase, table index, position counters.
   * - 2
     - Table read and quadrant. Known-symbol index.
   * - 3
     - Products. Bank read.
   * - 4
     - Rounded sums and saturation, which form the output register.

The detector branch leaves stage 1 and is 22 stages deep up to ``A_b``, with
one more stage for the shifted error. This sets the delays of 2 and 25 blocks
in sections 2.4 and 2.5.

The data-aided branch leaves the output register. Its stages are given in the
following table, and the update is made in stage 21.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Content
   * - 5
     - Differential products, header weights, pilot vectors of output 0.
   * - 6
     - Product sums. Pilot sum, first level.
   * - 7
     - Header rotation, weight and collection mask. Pilot sum, second
       level.
   * - 8 to 10
     - Header sum over both outputs and all lanes. Pilot sum, third level.
   * - 11
     - ``C``, and the vector for the angle (``C >>> 8`` at a completion,
       the pilot vector otherwise).
   * - 12 to 20
     - Vector angle.
   * - 21
     - Shifted error, update.

2.8 Start after reset
---------------------

A block with ``sb.live`` clear is void. Its symbols are replaced by zero at
the input, it makes no loop update, takes part in no configuration match and
no mapping, and its marks are ``MARK_DATA``. The loop, the NCO and the
position counters start from zero. Every register that holds ``sb``, ``ksb``
or a per-block setting is cleared by reset, so ``out.sb`` and ``out.ksb`` are
zero until the first block arrives at the output. ``pilot.foe_bank`` leaves
reset equal to ``pilot_bank`` of ``cfg_if.cfg``.

2.9 Status
----------

The status outputs are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Signal
     - Width
     - Meaning
   * - ``stat.foe_freq``
     - 16
     - ``F``, signed, in 2\ :sup:`-16` turn per symbol.
   * - ``stat.foe_clamp``
     - 1
     - Set by an update or load in which ``I`` or ``W`` was clipped, cleared
       by one without clipping and with the loop state (section 2.4). dl_mon
       holds the sticky bit.
   * - ``stat.foe_loaded``
     - 1
     - ``N``, the coarse estimate has been loaded (section 2.10).
   * - ``stat.foe_perr``
     - 16
     - ``E >>> 3``, the mean magnitude of the pilot phase error in
       2\ :sup:`-16` turn (section 2.12).
   * - ``stat.foe_final``
     - 1
     - ``T``, the frequency has settled (section 2.14).

2.10 Data-aided detector
------------------------

Blocks of 16QAM and 64QAM do not drive the fourth-power loop, whose detector
fails on these grids. Their frequency is found from the known symbols in two
steps. A coarse estimate from the header of both outputs loads the loop once
after a mapping is taken, and from then on the pilots of output 0 track the
phase with the PI loop of section 2.4. The detector works on the derotated
output ``r`` of the unit together with its ``ksb``, in the stages after the
output register (section 2.7). A known symbol ``q`` is the point
``h = (1 - 2*q[0]) + j*(1 - 2*q[1])``, and its quadrant is
``Q(q) = 2*q[1] + (q[0] xor q[1])``.

The load flag ``N`` and the pilot error filter ``E`` are part of the loop
state. ``N`` is cleared by reset and by a mapping taken, and set by the load.
In this section, block ``b`` is on ``out`` in the step in which block
``b + 4`` is on ``in``.

2.11 Coarse estimate from the header
------------------------------------

For symbol ``i`` of output ``o`` that is header symbol ``j >= 1`` of its
superframe, with ``r'`` the symbol before it on the same output (lane
``S-1`` of the previous block for lane 0, which is zero after a void block),
the product is

``z = (r * conj(r')) * (-j)^Q * w(j)``, with ``Q = (Q(known) - Q(known')) mod 4``
and ``w(j) = (j * (64 - j)) >> 4`` (3 to 64),

which removes the known modulation ``h * conj(h')`` exactly (28-bit parts).
The differential product turns by the offset per symbol against the current
NCO frequency and is unambiguous up to half a turn per symbol.

The weight ``w(j)`` makes the estimate the least-squares slope of the header
phase. With equal weights the phase deviations of the middle symbols cancel
in the sum, so the angle is set by header symbols 0 and 63 alone. The
deviation of the equalizer output from its known point in ACQ_FOE_DA is
about -22 dB of the symbol even without link noise (tap noise of the blind
equalizer), which leaves about 19 units of 2\ :sup:`-16` turn per symbol
per header with equal weights. The weights spread it over the whole header
and reduce it by a factor of about 3.3 for deviations that are independent
from symbol to symbol.

Each output collects the products of one whole header. An output that is
idle starts to collect at its header symbol 0, collects the products of
header symbols 1 to 63, and is done after header symbol 63. A done output
collects nothing more. The collected products of both outputs are added to
``C`` (40-bit parts, exact), and the headers are counted in ``H`` (4 bits),
both reset to zero. In the block in which the second output becomes done,
with ``K`` from ``foe_hdr_avg`` of that block,

* when ``H + 1 >= K``, ``C`` including the products of that block is
  complete. The vector angle (section 1.3) of ``(C.re >>> 8, C.im >>> 8)``
  gives the estimate ``c``, in turns per symbol, and ``C`` and ``H`` return
  to zero,
* otherwise ``H = H + 1`` and ``C`` keeps its sum for the next header,

and in both cases both outputs return to idle. When ``N`` is set in the step
in which a block is on ``out``, that block is not collected and both outputs
return to idle. The sum of ``K`` headers has a spread ``sqrt(K)`` times
smaller than one header, at the cost of ``K - 1`` more superframes before the
load. The weights of one output add up to 2,696, so ``C`` stays below
2\ :sup:`37` in magnitude for products of at most 2\ :sup:`20` before the
weight and ``K`` up to 16, and ``C >>> 8`` fits the 32-bit input of the
vector angle.

A mapping taken (section 2.6) at block ``m`` sets both outputs idle and
clears ``C`` and ``H`` before the products of block ``m`` are collected, and
``N`` is taken as clear for block ``m``. ``N`` and ``E`` are cleared at the
end of the step in which block ``m`` is on ``out``, and a load or pilot
update made in that step leaves them cleared. Products before the mapping
are not used, because the mapping is the first point at which the header
positions are known. A step in which ``ctl.foe_run`` is low acts on the
collection in the same way as a mapping taken at the block on ``out`` in
that step, so after a restart of acquisition the first load is measured
only on blocks that arrive after it.

The load from a completion in block ``b`` is made in the step in which block
``b + 21`` is on ``in``, when block ``b`` is live and of format 16QAM or
64QAM, ``foe_freeze`` of block ``b`` is clear, and ``N`` is clear and
``ctl.foe_run`` is high in that step. It sets

* ``I = W = clip(W + (signed16(c) << 16))``, with ``W`` before the load,
* ``N = 1``,

and sets ``stat.foe_clamp`` as an update does. ``U`` holds. A completion
that is not loaded is discarded, and the next header is collected. Only the
first load after a mapping is made, because later completions were measured
before it.

2.12 Pilot tracking
-------------------

For each block ``b`` the pilot vector is the sum over the lanes of output 0
marked as pilot of ``r * conj(h)`` (12-bit parts per symbol, 17-bit sum),
where ``h`` is the known symbol of the lane. Its vector angle (section 1.3)
is the phase error ``e = signed16(angle)``. The pilots of output 1 are not
used, because the equalizer leaves an arbitrary phase between its outputs
and the sum of both can cancel.

The pilot update from block ``b`` is made in the step in which block
``b + 21`` is on ``in``, when block ``b`` is live, of format 16QAM or 64QAM,
has at least one pilot on output 0, has ``foe_freeze`` clear and was not the
block of a completion, ``N`` was set at the end of the step in which block
``b - 2`` was on ``in``, and ``ctl.foe_run`` is high in the step of the
update. The condition on ``N`` admits exactly the blocks derotated with the
loaded frequency (section 2.5). With ``kp`` and ``ki`` of block ``b`` it
sets

* ``ei = (e << 16) >>> ki`` and ``ep = (e << 16) >>> kp``,
* ``I = clip(I + ei)`` and ``W = clip(I_old + ei + ep)``,
* ``E = E - (E >> 3) + |e|`` (19 bits unsigned),

and ``stat.foe_clamp`` as the detector update does. ``U`` holds. ``E`` is
set to 524287 by reset, by a mapping taken and in a step without
``ctl.foe_run``, so ``stat.foe_perr`` reads 65535 until the pilots have been
tracked.

The pilots sit on the reference ring, so a pilot at the right phase gives
``r * conj(h)`` of about 256 on the real axis in every format (it was about
384 for 16QAM and 448 for 64QAM with pilots at the grid corners). The error
``e`` is the angle of the pilot vector and not its projection, so the phase
gain of an update does not depend on the pilot amplitude, and the gains and
shifts below are those of corner pilots. The pilot vector of one block stays
within 17 bits for every amplitude of ``r``.

The loop delay is about 23 blocks from the NCO to the update, which is 736
symbols in the full build. The phase gain of one update is ``P * 2^-kp`` of
the error, where ``P`` is the pilot period, so ``kp`` must be chosen for the
number of pilots within the loop delay. ``kp`` of at least
``log2(P) + log2(23*S/P) + 1`` keeps the loop stable, for example 12 in the
full build and 9 in the reduced build. When ``P`` is larger than ``S``, as in
the reduced build, ``ki`` two to four above ``kp`` damps the loop. When
``P`` is at most ``S`` (``P`` of 16 or 32 in the full build), every block
carries pilots, so the loop makes one update per block and 23 updates fall
within its delay. ``ki`` must then be six to eight above ``kp`` (18 to 20
for ``kp`` 12) to damp the loop, and three or four above leave it without
settling.

The pilot loop pulls in only from a small residual frequency ``R`` left by
the coarse estimate, in 2\ :sup:`-16` turn per symbol. The error ``e`` is
limited to half a turn, so the proportional path alone holds at most
``|R| = 2^(15-kp)`` (8 at ``kp`` 12), and the integrator extends the pull-in
to less than ``2^(16-kp)``. From a larger residual the phase slips by whole
turns without locking. A residual below ``1/(2*P)`` turn per symbol, which
keeps the phase step between pilots under half a turn, is not enough,
because the loop delay spans many pilots. The residual is the error of the
header estimate, so ``K`` must make its spread small against
``2^(15-kp)``. For one header the spread is set by the link noise, by the
deviation of the equalizer output in ACQ_FOE_DA and by the laser phase noise
over the header. At the target SNR of 16QAM (Es/N0 16.5 dB) and a linewidth
of 200 kHz at 11.52 GBd the weighted sum of section 2.11 leaves about 5 units
from the link noise, 6 units from the equalizer and 15 units from the phase
noise, whose random walk the weights do not reduce, 17 units together, and
``K`` of 16 brings it to about 4 units. This is a calculation from the
header length and is the same for every pilot period.

2.13 Offsets beyond the range
-----------------------------

An offset ``f`` with ``1/16 < |f| < 1/8`` turn per symbol has the same
fourth power as ``f - sign(f)/8``, which lies inside the range. For QPSK
the loop therefore normally locks to that alias without reaching the clip,
and the symbols leave dl_foe turning by 1/8 turn per symbol. dl_foe cannot
tell this from a true offset of ``f - sign(f)/8`` and sets no
``stat.foe_clamp``. The superframe header is not found in such a stream, so
acquisition ends in the ACQ_FRAME timeout and restarts with the loop
cleared. Just beyond the range, where ``8f`` lies close to half a turn, the
noise of the detector can instead carry the loop up to the clip, which sets
``stat.foe_clamp``. The residual ``f - sign(f)*4095/65536`` is then small,
and when dl_cpr and dl_frame work at that residual the link can reach
ACQ_TRACK with the flag set. An offset that moves beyond the range while the
loop tracks it also pushes ``W`` to the clip and sets ``stat.foe_clamp``.

For 16QAM and 64QAM the header estimate is unambiguous up to half a turn per
symbol, and the load clips any offset beyond the range and sets
``stat.foe_clamp``. The header search of dl_frame itself must still find
the header at that offset.

2.14 Settled-frequency tag
--------------------------

The tag ``T`` is part of the loop state and marks a frequency that the phase
loops can follow from then on. It is set by the frequency-lock test below
and cleared by reset and at the end of every step in which ``ctl.foe_run``
is low. A load, a mapping taken and a format change leave it as it is, so
once set it holds through tracking until the next restart of acquisition.
``out.sb.fo_final`` of block ``b`` is ``T`` as it was at the end of the step
in which block ``b - 2`` was on ``in``, which is the stamp rule of the pilot
updates (section 2.12), so the tag is set exactly on the blocks derotated
with a settled frequency. ``stat.foe_final`` is ``T``.

The test divides the loop updates that are made into windows of ``C``
updates and compares each window with the one before it. It counts the
detector updates of QPSK blocks (section 2.4) and the pilot updates of 16QAM
and 64QAM blocks (section 2.12), but not a load. The state of the test is
given in the following table. All of it is cleared by reset, at the end of
every step in which ``ctl.foe_run`` is low and by a load (section 2.11), so
a window never spans a restart or a load.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Register
     - Format
     - Meaning
   * - ``Z``
     - U12
     - Updates in the current window.
   * - ``SF``
     - S25
     - Sum of ``F`` over the current window.
   * - ``SE``
     - S26
     - Sum of the detector error over the current window.
   * - ``Mp``
     - S13
     - Mean of ``F`` over the last window that closed.
   * - ``Mv``
     - 1
     - ``Mp`` holds the mean of a closed window.
   * - ``Jp``
     - 1
     - The last window that closed passed.

An update acts on the test with ``F`` the frequency before the update,
``e`` the error ``e`` of section 2.4 for a detector update and 0 for a pilot
update, and ``n = foe_lock_len + 5``, ``C = 2^n`` and ``B = 2^foe_lock_th``
from the active configuration of the block of the update. With
``SF' = SF + F`` and ``SE' = SE + e``,

* when ``Z + 1 < C``, ``Z = Z + 1``, ``SF = SF'`` and ``SE = SE'``,
* otherwise the window closes. With the mean ``M = SF' >>> n``, it passes
  when ``Mv = 1``, ``|M - Mp| <= B`` and ``|SE'| <= 2^(foe_lock_th + n + 1)``.
  ``T`` is set when it passes and ``Jp = 1``. Then ``Jp`` takes the result
  of the window, ``Mp = M``, ``Mv = 1``, and ``Z``, ``SF`` and ``SE`` return
  to zero.

A window therefore passes when the mean frequency has moved by at most
``B`` since the window before it and the mean detector error over the window
is at most ``2*B``, and ``T`` is set by the second of two windows in a row
that pass, no earlier than ``3*C`` updates after the start of the loop or
the load. A window that fails clears the run. ``Z + 1 >= C`` closes the
window also when a committed change has made ``C`` smaller than the updates
already counted. ``|F| <= 4095`` and ``|e| <= 4096`` keep ``SF`` and ``SE``
exact for every ``C``.

Both sums are needed. The loop word alone cannot tell a loop near its
offset from one whose integral gain has fallen as ``1/U`` while it pulls in
(section 2.4): from 500 MHz the word moves by less than ``B`` per window
while it is still 50 units short of the offset. The mean detector error of
a QPSK window measures that residual directly, and at Es/N0 10 dB in the
full build its spread is about 20 units for ``C`` of 32. The mean of the
word in turn rejects a loop that swings through a turning point, whose
mean error over the window is near zero while its mean frequency moves.
Means are taken over the window, not at its ends, so that the proportional
path of a settled pilot loop, which moves ``F`` by up to ``2^(15-kp)`` at
every update, averages out. A pilot update adds no error to ``SE``, because
its error is a phase and not a frequency, and the pilot error filter is
tested in ACQ_FOE_DA (Monitor).

At the reset values (``C`` of 32 updates, ``B`` of 8) a QPSK loop sets the
tag when its residual is within about 16 units plus the spread of the mean
error. For 16QAM and 64QAM the first window starts at the first pilot
update after the load, so no header decided before the load is tagged.
Output 0 carries a pilot in about one block of ``max(1, P/S)``, so the tag
comes ``3*C*max(1, P/S)`` steps after the load at the earliest. In the full
build at the frame of the register defaults (``P`` of 64) this is 192 steps,
less than the pilot error filter of ACQ_FOE_DA and the release dwell of the
start-up settings take together, so the window adds no time to a 16QAM or
64QAM acquisition there. In the reduced build at ``P`` of 16 it is 384
steps, which can hold the release beyond the release dwell.

3 dl_cpr
========

3.1 Ports and settings
----------------------

The unit connects as listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Port
     - Type
     - Use
   * - ``clk``
     - input
     - Clock.
   * - ``rst_n``
     - input
     - Synchronous active-low datapath reset.
   * - ``in``
     - ``dl_ksym_if.dst``
     - Derotated symbols ``x``, ``foe_phase``, ``ksb`` and sideband from
       dl_foe. ``in.step`` steps the unit.
   * - ``out``
     - ``dl_cpr_if.src``
     - Corrected symbols ``r``, decisions ``dec``, total phase ``theta``,
       quadrant jumps ``jump``, ``ksb`` and ``sb``.
   * - ``cfg_if``
     - ``dl_cfg_if.unit``
     - Committed configuration and its target block.
   * - ``sfs``
     - ``dl_sfs_if.unit``
     - Superframe start per output from dl_frame, for the per-lane format.
   * - ``ctl``
     - ``dl_ctl_if.sym``
     - Not used.

The active configuration follows the rule of section 2.2. The fields used are
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Width
     - Use
   * - ``cpr_window``
     - 7
     - Window ``W``, 8 to 64, even. The half window is ``h = W >> 1``
       limited to 4 .. 32.
   * - ``fmt``
     - 2
     - Format, which selects the grid (section 1.4) and the estimator.
   * - ``cpr_bps``
     - 1
     - Use blind phase search for QPSK.

A symbol is estimated by blind phase search when its format is 16QAM or
64QAM or the ``cpr_bps`` of its block is set, and by Viterbi-Viterbi
otherwise. The format is selected per lane and polarization at a superframe
start (Superframe Handling, Format Changes at the Superframe Start), and
``cpr_bps`` applies to whole blocks. Each polarization is handled alone.

The window of a symbol sums only symbols of its own segment. The stream of
each output is cut into segments at every symbol of a live block whose
estimator or grid differs from that of the symbol before it on the same
output. The symbol before lane 0 is lane ``S-1`` of the last live block.
The first live symbol after reset and the symbols of void blocks start no
segment. The grid of a symbol is that of its format, with 3 taken as QPSK. So a window never spans a change of format or
estimator, and the sums restart at the first symbol of the new format. Two
segment starts of one output must be at least 96 symbols apart. This holds
for format changes made at superframe starts, which are at least 96 symbols
apart, and ``cpr_bps`` must not change within 96 symbols of another segment
start.

Each estimator sees only the symbols that it estimates. The symbols of the
other estimator enter its branch as zero (operand isolation), so the branch
that is not selected does not toggle and adds nothing to its window sums.
This is what the segment rule gives, so the isolation changes no output. At a
change of estimator without a change of grid, as when ``cpr_bps`` changes
for QPSK, the window of the new estimator fills from the first symbol of the
change on.

3.2 Viterbi-Viterbi estimate
----------------------------

For every symbol ``x[n]`` the unit forms

* ``s = round(x^2, 5)`` (16-bit parts),
* ``v = round(s^2, 10)`` (21-bit parts),

and the window sum ``V[n]``, the sum of ``v[i]`` over the symbols ``i`` of
``n-h .. n+h-1`` that lie in the segment of ``n`` (section 3.1), exact in
27-bit parts. In hardware ``x`` is replaced by zero for every symbol
estimated by blind phase search, which gives ``v = 0``. With segment starts
at least 96 symbols apart, this alone gives the segment rule. The vector
angle of ``V[n]`` (section 1.3) gives ``A[n]``, and the raw estimate is

``e[n] = signed16(A[n] + 32768) >>> 2``, in ``[-8192, 8191]``.

3.3 Blind phase search
----------------------

The search tries 32 test phases ``phi_b = (b - 16)*512`` for ``b = 0 .. 31``,
which cover a quarter turn from -1/8 turn in steps of 1/128 turn. It works on
the symbol reduced to a quarter scale in 8 bits per rail,

``z = sat_8(round(x, 2))``,

so a rotated corner of the 64QAM grid (49 per rail at quarter scale) is
never clipped.

With ``k = |b - 16|`` and ``sg`` the sign of ``b - 16`` (+1 for ``b >= 16``),
the symbol is rotated by ``-phi_b`` as

* ``y_b.re = round(z.re*C[k] + sg*z.im*S[k], 7)``
* ``y_b.im = round(z.im*C[k] - sg*z.re*S[k], 7)``

with the constants ``C[k] = round(128*cos(2*pi*k/128))`` and
``S[k] = round(128*sin(2*pi*k/128))`` of the following table. The rotated
rails are exact in 9 bits, so no saturation is needed.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Table
     - Values for ``k = 0 .. 16``
   * - ``C``
     - 128, 128, 127, 127, 126, 124, 122, 121, 118, 116, 113, 110, 106, 103,
       99, 95, 91
   * - ``S``
     - 0, 6, 13, 19, 25, 31, 37, 43, 49, 55, 60, 66, 71, 76, 81, 86, 91

Each rail ``u`` of ``y_b`` is decided on the quarter-scale grid of
section 1.4, that of the format of the symbol's own lane for a data symbol
and that of QPSK for a known symbol (the reference point of section 1.4).
With ``l`` the decided level at quarter scale, the rail error is ``u - l``
and the rail distance is ``t = min(|u - l|, 31)``. The distance of the test
phase is ``D_b = t(y_b.re)^2 + t(y_b.im)^2`` (11 bits). For QPSK this gives
the distances of the first release. The window sum

``B_b[n]``, the sum of ``D_b[i]`` over the symbols ``i`` of
``n-h .. n+h-1`` that lie in the segment of ``n`` (section 3.1),

is exact in 17 bits. In hardware ``z`` is replaced by zero and ``D_b`` is
forced to zero for every symbol estimated by Viterbi-Viterbi. The sums are
formed from running sums, and a window that reaches over a segment start
``c`` of a symbol estimated by blind phase search takes the running sum up
to ``c`` in place of its lead or lag sum. The selected test phase ``m[n]``
is the smallest ``b`` among those with the smallest ``B_b[n]``, and the raw
estimate is

``e[n] = (m[n] - 16)*512``, in ``[-8192, 7680]``.

The word lengths of the search are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Value
     - Bits
     - Count per symbol
   * - ``z``
     - 8 signed per rail
     - 1
   * - Sums before the rounding of ``y_b``
     - 16 signed per rail
     - 32
   * - ``y_b``
     - 9 signed per rail
     - 32
   * - ``t``
     - 5 unsigned
     - 64
   * - ``D_b``
     - 11 unsigned
     - 32
   * - ``B_b`` and the running sums
     - 17
     - 32
   * - ``m``
     - 5 unsigned
     - 1

3.4 Window and lookahead
------------------------

Symbols before the first block and the symbols of void blocks add nothing to
either window. The windows span block edges and end at segment starts
(section 3.1). They are made from running sums, and the unit looks 32
symbols ahead, so the latency does not depend on
``W``.

3.5 Unwrap
----------

The raw estimate of the selected estimator has a quarter-turn ambiguity. With
``g = e[n] - e[n-1]``, the quadrant step is ``-1`` when ``g >= 8192``, ``+1``
when ``g < -8192`` and 0 otherwise. The quadrant count ``k[n]`` is the sum of
the steps modulo 4, so the phase is

``p[n] = (e[n] + 16384*k[n]) mod 65536``.

Within a block ``k`` is a parallel prefix sum of the 2-bit steps. ``e`` and
``k`` of lane ``S-1`` carry to lane 0 of the next block, also across a change
of estimator. ``jump[n]`` is set when the step of symbol ``n`` is not zero.

3.6 Outputs
-----------

The outputs of each polarization and lane are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Output
     - Value
   * - ``r``
     - ``x`` derotated by ``p[n]`` (section 1.2).
   * - ``dec``
     - ``dec[2:0]`` is the level index of ``r.re`` and ``dec[5:3]`` the level
       index of ``r.im`` on the full-scale grid of the symbol's format
       (section 1.4), for known symbols as well.
   * - ``theta``
     - ``(foe_phase[n] + p[n]) mod 65536``.
   * - ``jump``
     - Quadrant step of symbol ``n`` not zero.
   * - ``ksb``, ``sb``
     - Passed through from the same block.

3.7 Pipeline and latency
------------------------

The latency is exactly ``LAT_CPR = 27 + CPR_LOOKAHEAD`` steps (28 in the full
build, 35 in the reduced build) for both estimators. The stages are given in
the following table, with ``LA = CPR_LOOKAHEAD``.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Stage
     - Viterbi-Viterbi
     - Blind phase search
   * - 1
     - Input, estimator and segment starts per lane
     - Input, reduced symbol
   * - 2 to 5
     - Square, round, square, round, with the input of search symbols zero
     - Reduced symbol held (zero for Viterbi-Viterbi symbols), rotated
       rails, rail distances, test-phase distances
   * - 6 to 8
     - Running sum at every symbol, then ``2*LA`` blocks of history
     - The same for each test phase
   * - ``9+LA``
     - Window sums
     - Window sums, cut at a segment start
   * - ``10+LA`` to ``12+LA``
     - Vector angle
     - Minimum search, two levels per stage
   * - ``13+LA`` to ``18+LA``
     - Vector angle
     - Raw estimate held
   * - ``19+LA``, ``20+LA``
     - Quadrant steps, prefix sum, phase
     - (shared)
   * - ``21+LA`` to ``26+LA``
     - Table, derotation
     - (shared)
   * - ``27+LA``
     - Decisions and output register
     - (shared)

The vector angle is the longer branch, so the raw estimate of the search is
held six steps before the selection. The active configuration applies to the
block in stage 1. The window of block ``b`` is formed at stage ``9+LA`` with
the ``h`` of block ``b``, and the estimator and the grid of block ``b`` are
those of its own configuration.

3.8 Start after reset
---------------------

A block with ``sb.live`` clear is void. Its symbols are replaced by zero at
the input, it adds nothing to any window, it leaves the unwrap state alone
and it takes part in no configuration match. The unwrap starts from ``e = 0``
and ``k = 0`` at the first live block. ``sb``, ``ksb`` and ``jump`` are
cleared by reset in every stage. The other outputs of void blocks follow the
rules above (``r`` is zero).

4 Clock gating
==============

The data pipelines of dl_foe and dl_cpr load only on the step, so their
clocks are gated. The gated banks are listed in the following table.

.. list-table:: Gated banks of dl_foe and dl_cpr
   :header-rows: 1
   :widths: 22 38 40

   * - Module
     - Bank
     - Gate enable
   * - dl_foe_det
     - Lag products, differences, normalized terms, squaring and tree stages
     - Step
   * - dl_foe_da
     - Known-symbol products, turns and error stages
     - Step
   * - dl_foe, dl_sincos, dl_derotate
     - Symbol and phase copies, table lookup and derotation stages
     - Step
   * - dl_cordic_vec, dl_foe_tree
     - CORDIC and adder tree stages
     - Step
   * - dl_step_delay
     - Delay line
     - Step, or ``rst_n`` low when it clears
   * - dl_cpr
     - Input symbols, phases and the output block
     - Step
   * - dl_cpr_bps, dl_cpr_bps_lane, dl_cpr_min
     - Reduced symbols, rotated test points, distances and minimum search stages
     - Step
   * - dl_cpr_window, dl_cpr_slide_group
     - Window products and sliding sums
     - Step
   * - dl_cpr_unwrap
     - Estimate, unwrapped phase and jump stages
     - Step

Each gate is a dl_clkgate instance, as described for the equalizer (Equalizer, Clock gating). A bank with a reset has its gate enabled while its reset is asserted, so the synchronous reset still reaches it. Registers with a reset other than the delay lines, such as the loop state,
the live flags and the gears, run on ``clk``.
