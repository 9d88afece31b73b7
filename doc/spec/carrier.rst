..
   =============================================================================
   carrier.rst : frequency and phase recovery, dl_foe and dl_cpr
   =============================================================================

================
Carrier recovery
================

Carrier recovery is made of two symbol-domain units. dl_foe removes the
frequency offset with a blind fourth-power detector, a PI loop and a per-symbol
NCO, and attaches the known-symbol sideband of the superframe. dl_cpr removes
the remaining phase with a Viterbi-Viterbi estimate over a sliding window,
unwraps it in quarter turns and decides every symbol. Both units take one block
of ``SYMBOLS`` symbols per polarization in every symbol step and hold their
state between steps. This release supports QPSK.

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
     - ``foe_clamp`` and ``foe_freq``.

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
* ``s = round(dn^2, 12 + 2*h)`` (complex square, 15-bit parts),
* ``k`` is the number of the values 5931642, 8388608 and 11863283 that are
  at most ``m >> (2*h)``,
* ``z = round(s^2, 10 + k)`` (17-bit parts),

where the complex square of ``a + jb`` is ``(a*a - b*b) + j(2*a*b)``. The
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
``[-8191*65536, 8191*65536]``, so ``|F| <= 8191``, just under 1/8 turn per
symbol. The detector itself is unambiguous for offsets below 1/16 turn per
symbol (``|8f| < 1/2``). At the slowest symbol rate of the full build
(9.216 GBd at 2.5 samples per symbol) an offset of 500 MHz is 0.054 turn per
symbol, which is inside that range.

The integral shift ``g`` is 6 for the first 128 updates, 7 for the next 128,
8 for the next 256, and so on up to ``ki``. Until it reaches ``ki`` the
integral gain ``2^-g`` lies between ``1/U`` and ``2/U``, so the integrator
stays close to the running mean of the detector and the offset at the start
decays at least as fast as ``1/U``. Half that gain, as a shift of the full
bit length gives, would leave an offset that decays only with the square root
of ``U``, and a fixed integral shift would need several times
2\ :sup:`ki` updates. After ``2^ki`` updates the loop
runs with the programmed gains, and ``kp`` sets how much detector noise
reaches ``F`` directly. ``U`` is cleared only by reset.

The update from block ``b`` is made only when block ``b`` is live
(section 2.8), ``foe_freeze`` of the active configuration of block ``b`` is
clear, and ``ctl.foe_run`` is high in the step in which the update is made,
which is the step in which block ``b + 23`` is on ``in``. ``kp`` and ``ki``
are those of block ``b``. Otherwise ``I``, ``W``, ``U`` and the status hold.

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
the mapped block on, lane ``i`` of output ``o`` is at position
``(pos[o] + i) mod L``, and the position advances by ``S`` per block. A
mapping stays in force when ``map.valid`` falls and is replaced only by the
next mapping taken. A change of ``P`` or ``M`` needs a new mapping.

Each symbol of each output carries ``ksb = {mark, known}``. Before the first
mapping every mark is ``MARK_DATA`` and ``known`` is 0. After it the mark
follows the position, ``known`` is the symbol of the sequence of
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

A 2-bit known symbol ``q`` is the QPSK point with I negative when ``q[0]`` is
set and Q negative when ``q[1]`` is set.

2.7 Pipeline and latency
------------------------

The latency is exactly ``LAT_FOE = 4`` steps. When block ``b`` is on ``in``
in step ``t``, its derotated symbols, ``foe_phase``, ``ksb`` and unchanged
``sb`` are on ``out`` in step ``t + 4``. The output registers hold between
steps. Stage ``k`` holds the block in step ``t + k``, as listed in the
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
     - Set by an update in which ``I`` or ``W`` was clipped, cleared by an
       update without clipping. dl_mon holds the sticky bit.

2.10 Not in this release
------------------------

The data-aided detector for 16QAM and 64QAM and the coarse estimate from the
header are not built. The known-symbol sideband that they will use is already
produced.

3 dl_cpr
========

3.1 Ports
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
   * - ``ctl``
     - ``dl_ctl_if.sym``
     - Not used in this release.

The active configuration follows the rule of section 2.2. The only field used
is ``cpr_window`` (``W``, 8 to 64, even). The half window is
``h = W >> 1`` limited to 4 .. 32.

3.2 Phase estimate
------------------

Each polarization is handled alone. For every symbol ``x[n]`` the unit forms

* ``s = round(x^2, 5)`` (16-bit parts),
* ``v = round(s^2, 10)`` (21-bit parts),

and the window sum ``V[n] = sum of v[i] for i = n-h .. n+h-1`` (27-bit parts,
exact). Symbols before the first block count as zero. The vector angle of
``V[n]`` (section 1.3) gives ``A[n]``, and the raw estimate is

``e[n] = signed16(A[n] + 32768) >>> 2``, in ``[-8192, 8191]``.

The window spans block edges. It is made from running sums, and the unit looks
32 symbols ahead, so the latency does not depend on ``W``.

3.3 Unwrap
----------

The raw estimate has a quarter-turn ambiguity. With ``g = e[n] - e[n-1]``, the
quadrant step is ``-1`` when ``g >= 8192``, ``+1`` when ``g < -8192`` and 0
otherwise. The quadrant count ``k[n]`` is the sum of the steps modulo 4, so the
phase is

``p[n] = (e[n] + 16384*k[n]) mod 65536``.

Within a block ``k`` is a parallel prefix sum of the 2-bit steps. ``e`` and
``k`` of lane ``S-1`` carry to lane 0 of the next block. ``jump[n]`` is set
when the step of symbol ``n`` is not zero.

3.4 Outputs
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
     - ``dec[2:0]`` is 1 when ``r.re >= 0`` and 0 otherwise. ``dec[5:3]`` is 1
       when ``r.im >= 0`` and 0 otherwise.
   * - ``theta``
     - ``(foe_phase[n] + p[n]) mod 65536``.
   * - ``jump``
     - Quadrant step of symbol ``n`` not zero.
   * - ``ksb``, ``sb``
     - Passed through from the same block.

3.5 Pipeline and latency
------------------------

The latency is exactly ``LAT_CPR = 27 + CPR_LOOKAHEAD`` steps (28 in the full
build, 35 in the reduced build). The stages are given in the following table,
with ``LA = CPR_LOOKAHEAD``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Stage
     - Content
   * - 1
     - Input.
   * - 2 to 5
     - Square, round, square, round.
   * - 6 to 8
     - Running sum at every symbol, then ``2*LA`` blocks of history.
   * - ``9+LA``
     - Window sums.
   * - ``10+LA`` to ``18+LA``
     - Vector angle.
   * - ``19+LA``, ``20+LA``
     - Quadrant steps, prefix sum, phase.
   * - ``21+LA`` to ``26+LA``
     - Table, derotation.
   * - ``27+LA``
     - Decisions and output register.

The active configuration applies to the block in stage 1, and the window of
block ``b`` is formed at stage ``9+LA`` with the ``h`` of block ``b``.

3.6 Start after reset
---------------------

A block with ``sb.live`` clear is void. Its symbols are replaced by zero at
the input, so it adds nothing to any window, it leaves the unwrap state alone
and it takes part in no configuration match. The unwrap starts from ``e = 0``
and ``k = 0`` at the first live block. ``sb``, ``ksb`` and ``jump`` are
cleared by reset in every stage. The other outputs of void blocks follow the
rules above (``r`` is zero).

3.7 Not in this release
-----------------------

Blind phase search for 16QAM and 64QAM is not built. The latency already holds
its depth (32 test phases), so adding it changes neither ``LAT_CPR`` nor the
update delay.
