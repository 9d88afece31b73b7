=========
Equalizer
=========

The equalizer is a 2x2 T/2-spaced butterfly (dl_mimo) adapted by a blind
gradient loop. dl_err forms the error of every output symbol from the
carrier-corrected symbols of dl_cpr, and dl_grad correlates it with the
delayed equalizer input, scales the gradient, updates one accumulator per tap
and hands a new coefficient bank to dl_mimo every block. The update computed
from block n is used by block n + D, where D = UPD_DELAY is one constant per
build. dl_grad also keeps the main tap centred by requesting one-symbol
gearbox shifts, and takes tap snapshots and tap loads at named blocks.

All three units are block-stepped in the symbol domain. In this section
"step q" is the step in which block q (``sb.seq`` = q) is on ``dl_mimo.in``
and ``dl_grad.in``. Because every symbol unit has a fixed latency in steps,
all block numbers below are exact.

1 Build constants
=================

The following table lists the constants of the equalizer per build. The
centre index is c = MAX_TAPS/2.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Constant
     - Full
     - Reduced
     - Formal
   * - LANES, SYMBOLS (S)
     - 64, 32
     - 8, 4
     - 4, 2
   * - MAX_TAPS, centre index c
     - 24, 12
     - 8, 4
     - 8, 4
   * - History HIST = c - 1, lookahead LOOK = c - 1
     - 11, 11
     - 3, 3
     - 3, 3
   * - Window length W = LANES + MAX_TAPS - 2
     - 86
     - 14
     - 10
   * - LAT_MIMO, LAT_GRAD
     - 6, 8
     - 5, 6
     - 5, 6
   * - UPD_DELAY (D)
     - 52
     - 56
     - 64
   * - LEAD_K
     - 84
     - 118
     - 158
   * - Delay-line depth DL_DEPTH
     - 64
     - 64
     - 64

dl_mimo needs LANES >= c + 1, which the full and reduced builds meet. The
formal build is used for the schedule proof only (section 9).

2 Ports
=======

The ports of the three units are listed in the following table. Every unit
also has ``clk``, ``rst_n`` (synchronous datapath reset) and
``cfg_if`` (``dl_cfg_if.unit``).

.. list-table::
   :header-rows: 1
   :widths: 14 12 22 52

   * - Unit
     - Port
     - Type
     - Use
   * - dl_mimo
     - ``in``
     - ``dl_blk_if.dst``
     - Symbol-aligned sample blocks and sideband from dl_interp.
   * - dl_mimo
     - ``coef``
     - ``dl_coef_if.mimo``
     - Next bank from dl_grad, active bank back to dl_grad.
   * - dl_mimo
     - ``out``
     - ``dl_sym_if.src``
     - Equalized symbol blocks with the input sideband.
   * - dl_err
     - ``cpr``
     - ``dl_cpr_if.dst``
     - Corrected symbols ``r``, total phase ``theta`` and sideband.
   * - dl_err
     - ``err``
     - ``dl_err_if.src``
     - Error per output symbol, its block number and valid flag.
   * - dl_err
     - ``sfs``
     - ``dl_sfs_if.unit``
     - Superframe start per output from dl_frame, for the per-lane format.
   * - dl_err
     - ``ctl``
     - ``dl_ctl_if.sym``
     - ``eq_run``.
   * - dl_grad
     - ``in``
     - ``dl_blk_if.dst``
     - The same blocks as ``dl_mimo.in``.
   * - dl_grad
     - ``err``
     - ``dl_err_if.dst``
     - Error blocks from dl_err.
   * - dl_grad
     - ``coef``
     - ``dl_coef_if.grad``
     - Next bank to dl_mimo.
   * - dl_grad
     - ``shift``
     - ``dl_shift_if.requester``
     - Centroid shift requests to the gearbox.
   * - dl_grad
     - ``tap``
     - ``dl_tap_if.eq``
     - Tap snapshot and tap load.
   * - dl_grad
     - ``ctl``
     - ``dl_ctl_if.sym``
     - ``eq_init``.
   * - dl_grad
     - ``stat``
     - ``dl_stat_if.grad``
     - ``cent_shift`` and ``sing_event``.

The coefficient interface carries the signals in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Signal
     - Direction
     - Use
   * - ``load``
     - grad to mimo
     - ``tag`` is valid. It is 1 in every step from step D + 1 on, counting
       the first step after reset as step 0, and in the step after a tap
       load (section 6.4).
   * - ``tag``
     - grad to mimo
     - Block for which ``taps`` is meant.
   * - ``taps``
     - grad to mimo
     - Next bank, ``taps[i][j][m]`` = h_ij[m], i output and j input
       polarization (0 = X).
   * - ``active``
     - mimo to grad
     - The active bank register of dl_mimo.

3 Settings
==========

Each unit keeps its own active copy of the configuration, loaded at reset and
changed by the commit rule of the symbol domain: a commit with target T
applies to block T and later blocks of that unit. dl_mimo matches T against
the block on ``in``, dl_err against the block on ``cpr`` and dl_grad against
the block on ``err``, so a dl_grad setting applies from the update computed
from block T. The fields used are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 56

   * - Field
     - Width
     - Unit
     - Use
   * - ``num_taps``
     - 5
     - mimo, grad
     - Taps N. Values are clamped to 8..MAX_TAPS and rounded down to a
       multiple of 4.
   * - ``num_samp``
     - 6
     - grad
     - Gradient positions N_samp, clamped to 4..S.
   * - ``mu_shift``
     - 5
     - grad
     - Step shift, clamped to 8..16.
   * - ``leak_en``, ``leak_shift``
     - 1, 5
     - grad
     - Leakage enable and shift (0..31).
   * - ``eq_freeze``
     - 1
     - grad
     - Hold the accumulators.
   * - ``cma_radius``
     - 12
     - err
     - CMA radius R, in units of 64 LSB² of ``r``.
   * - ``fmt``
     - 2
     - err
     - Format, which selects the rings and the grid.
   * - ``err_force``, ``err_mode``
     - 1, 2
     - err
     - Error mode override.
   * - ``centroid_en``
     - 1
     - grad
     - Enable centroid requests.
   * - ``centroid_thresh``
     - 16
     - grad
     - Imbalance threshold, in units of 16 tap LSB².
   * - ``centroid_persist``
     - 8
     - grad
     - Consecutive evaluations over the threshold (0 acts as 1).
   * - ``sing_en``
     - 1
     - grad
     - Enable the singularity guard.
   * - ``sing_thresh``
     - 8
     - grad
     - Determinant threshold, in units of 1/256 of the tap power (0 never
       detects).

CMA drives the output to the gain at which E|y|⁴ = 64·R·E|y|² over the
symbols received, so ``cma_radius`` must be that of the sent superframe
(header, pilots and data) at the reference power ``P_ref`` = 32768 LSB²
(Carrier recovery, section 1.4):

   R = round(E|s|⁴ / (64·E|s|²))

over one superframe, rounded to the nearest integer. Header and pilot
symbols lie on the reference ring, so E|s|² = ``P_ref`` for every format.
With ``K = 64 + M`` known symbols in a superframe of ``L = 64 + M·P``
symbols and the data kurtosis κ = E|s|⁴/``P_ref``² of the ideal grid (1 for
QPSK, 1.32 for 16QAM, 58/42 for 64QAM), this is

   R = round(512·(K + (L - K)·κ) / L)

The following table gives the value for the frame of the register defaults
(``P`` = 64, ``M`` = 31, ``L`` = 2048) and for ``P`` = 16, ``M`` = 12
(``L`` = 256).

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Format
     - ``R``, ``P`` = 64, ``M`` = 31
     - ``R``, ``P`` = 16, ``M`` = 12
   * - QPSK
     - 512 (0x200)
     - 512
   * - 16QAM
     - 668
     - 627
   * - 64QAM
     - 698
     - 649

4 dl_mimo
=========

4.1 Sample window
-----------------

The filter works on the true sample stream, the stream that the gearbox would
have delivered without any symbol shift. Output block b is computed from a
window of W samples per polarization::

   win_b[w] = x[w - HIST]     w = 0 .. W-1

where x[k] is the true stream with x[0] on lane 0 of block b. The window
holds HIST samples before the block, the LANES samples of the block and LOOK
samples after it. dl_mimo keeps a tail register T of HE = HIST + 2 samples per
polarization (T[HE-1] newest), the last HE samples of the true stream before
the nominal start of the block on ``in``. When block b arrives with data d and
sideband shift s, its history h is formed from T as follows:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``sb.shift``
     - History h[k], k = 0..HIST-1
   * - NONE
     - T[k+2]
   * - DROP
     - T[k+4] for k < HIST-2, then ``dropped[pol][0]``, ``dropped[pol][1]``
   * - REPEAT
     - T[k] (the two oldest samples re-enter, the newest two are the
       repeated symbol)

The tail then becomes the last HE samples of h followed by d:
T'[k] = Z[LANES - 2 + k] with Z = h ++ d. The lookahead of block b is taken
from block b+1 (data d1, shift s1) in the same way:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``sb.shift`` of b+1
     - Lookahead a[k], k = 0..LOOK-1
   * - NONE
     - d1[k]
   * - DROP
     - ``dropped[pol][k]`` for k < 2, d1[k-2] otherwise
   * - REPEAT
     - d1[k+2]

So win_b = h_b ++ d_b ++ a_b. Every output symbol is therefore computed from
the samples that surround it in the true stream, whatever shift happened at
the block edge.

4.2 Filter
----------

Taps are complex 10-bit integers with unity 256. For taps N the tap window is
c - N/2 <= m <= c + N/2 - 1. Output i of symbol n (0..S-1) of block b is::

   acc  = sum_j sum_m h_ij[m] · win_b[j][2n + MAX_TAPS - 1 - m]     (complex, exact)
   y    = sat10((acc + 128) >> 8)                                    (per rail)

with the sum over the tap window only, so the main tap m = c reads the
on-time sample 2n of the block. The complex product is the plain product
(no conjugate). Taps outside the window are ignored, and their multipliers
have both operands forced to zero. ``out.data[i][n]`` = y and ``out.sb`` is
the sideband of block b.

Each complex product is built from three real products in the integer Gauss
form. With h = hr + j·hi and x = xr + j·xi::

   k1 = hr · (xr + xi)     k2 = xr · (hi - hr)     k3 = xi · (hr + hi)
   re = k1 - k3            im = k1 + k2

The pre-additions are one bit wider than their operands. The sums of k1, k2
and k3 over the taps are kept apart through the adder tree and combined in
the rounding step. Every sum wraps in the width of acc, which is exact
because re and im fit in it.

4.3 Coefficient banks
---------------------

The active bank register A_m is reset to zero. In step q it loads as follows,
in order of priority:

1. ``coef.load`` = 1 and ``coef.tag`` = q: A_m takes ``coef.taps``.
2. Otherwise A_m holds.

When block q is a landing block (``sb.shift`` != NONE and ``sb.shift_taps`` =
1), the loaded or held bank is shifted by two positions in every filter before
it is written: for DROP h'[m] = h[m-2] with h'[0] = h'[1] = 0, for REPEAT
h'[m] = h[m+2] with h'[MAX_TAPS-2] = h'[MAX_TAPS-1] = 0. Block q is filtered
with the bank written in step q, which is also the bank on ``coef.active``
until step q+1. With a frame shift (``shift_taps`` = 0) the bank is not
shifted, so the output stream drops or repeats one symbol at the block edge.

4.4 Latency
-----------

The output of block q is on ``out`` in step q + LAT_MIMO. Block q is held
in the window registers until block q + 1 supplies its lookahead. The
operand registers, which hold the pre-added samples and taps, take the next
step. The products are then summed in groups of four terms in the same step,
each group one multiply-add, and the rest of the adder tree takes one step
per stage of four terms. So the 2·MAX_TAPS terms of one output take three
stages in the full build and two in the reduced build, the first of them
together with the products. The recombination and the rounding take the last
step. There are no delay registers.

5 dl_err
========

5.1 Error mode
--------------

The error mode of each symbol is chosen when its block is on ``cpr``, from
the format of its lane and polarization, as listed in the following table.
``err_force`` and ``err_mode`` are those of the active configuration. The
value 3 of ``err_mode`` and of ``ctl.err_mode`` acts as CMA, and the format
code 3 acts as QPSK.

.. list-table:: Error mode of a symbol
   :header-rows: 1
   :widths: 34 33 33

   * - Condition
     - QPSK symbol
     - 16QAM or 64QAM symbol
   * - ``err_force`` set
     - ``err_mode``
     - ``err_mode``
   * - ``ctl.state`` is ACQ_TRACK
     - CMA
     - DD-LMS
   * - Any other state
     - CMA
     - ``ctl.err_mode``

The format of the lane is used here, not the format that dl_mon applied to
``ctl.err_mode``, because dl_mon sees a block about ``LAT_FRAME`` steps after
dl_err does. A format change in ACQ_TRACK therefore switches the error
together with the grid of dl_cpr at the superframe start. CMA on the first
16QAM or 64QAM symbols after QPSK would pull the converged taps off for the
next superframes.

``ctl.state`` and ``ctl.err_mode`` change at block boundaries, and every mode
has the same latency, so the update delay D does not depend on the mode. The
format and ``cma_radius`` are selected per lane and polarization at a
superframe start (Superframe Handling, Format Changes at the Superframe
Start). Every other field applies to whole blocks.

5.2 Error
---------

Every mode forms a vector ``u`` per symbol of ``cpr.r`` (10-bit rails) and
rotates it back into the frame of the equalizer output by the total phase
θ = ``cpr.theta``::

   k    = ((θ + 128) >> 8) mod 256
   v    = u · (C[k] + j·S[k])                   (complex product, exact)
   e    = sat8((v + 2^17) >> 18)                (per rail)

with the constant tables C[k] = round(256·cos(2πk/256)) and
S[k] = round(256·sin(2πk/256)). The table is built from the 65 values of
the first quarter and the quadrant symmetries, which gives the same values.
The vector ``u`` of each mode is the following.

CMA and RDE use the modulus deviation from a radius ``R``::

   p    = re(r)² + im(r)²                       (20-bit unsigned)
   q    = p >> 6
   dev  = q - R                                 (15-bit signed)
   u    = r · dev                               (per rail, 25-bit signed)

CMA takes ``R = cma_radius``. RDE takes the radius of the nearest ring of the
format of the symbol, which is ring ``j``, the largest index with
``q >= T[j]`` (``T[0] = 0``). The rings of each format are those of its
ideal grid at the reference power (Carrier recovery, section 1.4), the
squared moduli ``n·G²`` of its points in units of 64 LSB² rounded to the
nearest integer. The thresholds ``T`` are placed at the mean of the
neighbouring ideal ring amplitudes, squared and rounded up. Both are given in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Format
     - Radius ``R[j]``
     - Threshold ``T[j]``, ``j >= 1``
   * - QPSK
     - 512
     - none
   * - 16QAM
     - 102, 512, 922
     - 269, 702
   * - 64QAM
     - 24, 122, 219, 317, 414, 610, 707, 902, 1195
     - 64, 168, 266, 365, 508, 658, 802, 1044

DD-LMS subtracts the decision. The decision ``d`` of each rail is the
full-scale integer level (Carrier recovery, section 1.4) of the level index
``i`` in ``cpr.dec`` (``dec[2:0]`` for the real rail, ``dec[5:3]`` for the
imaginary rail) on the grid of the format of the symbol, and::

   u    = (r - d) · 512                         (per rail, 25-bit signed)

The factor 512 gives DD-LMS the mean loop gain of CMA at the QPSK radius,
where CMA corrects only the radial part of the error, so the same
``mu_shift`` suits both. With 1024, DD-LMS would act on both parts at the
radial gain of CMA, which doubles its loop gain and puts it at the stability
edge of the delayed update.

A known symbol (``cpr.ksb`` mark ``MARK_HEADER`` or ``MARK_PILOT``) lies on
the reference ring in every format and is not a grid point of 16QAM or
64QAM. For a known symbol, DD-LMS takes for ``d`` its reference point
(Carrier recovery, section 1.4), ``±128`` per rail by the sign of the rail of
``r``, and RDE takes the ring ``R = 512``. CMA is the same for every symbol.
For QPSK this is the grid decision and ring, so QPSK errors are unchanged.
Before frame lock every mark is ``MARK_DATA``.

5.3 Output
----------

The error of block q of ``cpr`` is on ``err`` six steps later (LAT_ERR) with
``err.seq`` = ``cpr.sb.seq`` of that block. ``err.valid`` is ``ctl.eq_run``
sampled in the step in which the block was on ``cpr``, and is 0 after reset
until the first block has passed. The stages are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Content
   * - 1
     - Squares, table, decided levels, known-symbol flags, ``ctl.err_mode``
       and ``ctl.state``.
   * - 2
     - Mode of each symbol, ``q``, the ring comparisons and ``r - d``.
   * - 3
     - Radius and ``dev``.
   * - 4
     - ``u``.
   * - 5
     - Rotation products.
   * - 6
     - Rounded and saturated error.

6 dl_grad
=========

6.1 Delay line
--------------

In step q + 1 the window win_q of block q (section 4.1, built from ``in`` by
the same rules as dl_mimo) and q itself are written to the delay line at
address q mod DL_DEPTH. When the error block n arrives, the delay line is
read at address n mod DL_DEPTH. The gradient of block n is valid when all of
the following hold:

* ``err.valid`` is 1 for block n.
* The stored block number equals n.
* At least DL_DEPTH steps have passed since reset in the step after block n
  was on ``err``. Steps are counted from 0 for the first step after reset.

6.2 Gradient
------------

The gradient of block b takes part at the positions

.. code-block:: text

   o(b) = ((b · 40503) mod 2^16) >> (16 - log2(S))
   P(b) = { (floor(k·S/N_samp) + o(b)) mod S : k = 0..N_samp-1 }

where b is the 16-bit block number of the error block (``err.seq``) and
N_samp is that of block b. The errors of the other lanes are forced to zero
before the multipliers. For each filter and each tap m inside the window of N
(section 4.2)::

   G_ij[m] = sum_{n in P(b)} e_i[n] · conj(win_b[j][2n + MAX_TAPS - 1 - m])   (exact)

The products use the Gauss form of section 4.2 with e·conj(x), so that
k1 = er·(xr - xi), k2 = xr·(ei - er), k3 = xi·(er + ei), re = k1 + k3 and
im = k1 + k2. The three sums are recombined in the step after the adder
tree.

Taps outside the window get G = 0. G is then divided by N_samp, through a
constant multiplier, and brought to the accumulator scale::

   NORM[N_samp] = round(2048 / N_samp)
   g   = (G · NORM + 2^10) >> 11                          (per rail)
   Δ   = sat24(g << (14 - mu))               mu <= 14
   Δ   = (g + 2^(mu-15)) >> (mu - 14)        mu = 15, 16

So g is the mean correlation of one position, one unit of g moves a tap by
2^-mu LSB, and mu is the only shift between the gradient and the tap. The
step per block does not depend on S or N_samp.

The offset o(b) moves the positions from block to block. A superframe is a
whole number Lb of blocks and its symbols keep their lanes, so fixed
positions would see the same Lb·N_samp symbols of every superframe. In a
short superframe of the full build these are mostly header and pilot
symbols (10 of 12 at L = 96 with N_samp = 4), whose repeated pattern then
sets the taps. The multiplier 40503 is 2^16·(√5 - 1)/2 rounded, so the
offsets of the blocks at one superframe position spread evenly over the
lanes for every Lb. When N_samp equals S every lane takes part and the
offset has no effect, which is always the case in the reduced build.

Operand isolation is an invariant of the gradient stage. In every step, both
operands of every multiplier of a lane outside P(b) are zero (the three error
operands ``re``, ``im - re`` and ``re + im``, and the three sample operands
``re``, ``im`` and ``re - im`` of every tap), and so are the sample operands
of every tap outside the window. The operands of a lane that stays outside
the positions from one block to the next therefore hold, whatever the error
and sample data do. The following table gives the positions at o(b) = 0 for
the reduced build and some of the full build.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - S, N_samp
     - Positions P
   * - 4, 4
     - 0, 1, 2, 3
   * - 32, 4
     - 0, 8, 16, 24
   * - 32, 5
     - 0, 6, 12, 19, 25
   * - 32, 12
     - 0, 2, 5, 8, 10, 13, 16, 18, 21, 24, 26, 29
   * - 32, 32
     - 0 to 31

6.3 Accumulators and taps
-------------------------

Each tap rail has a 24-bit accumulator a, reset to zero. An applied update of
block n is::

   L  = leak_en ? (a >>> leak_shift) : 0
   a' = sat24(a - Δ - L)         inside the tap window
   a' = 0                        outside the tap window

An update is applied when the gradient is valid, ``eq_freeze`` of block n is
0, and the update is not discarded (section 6.5). Otherwise the accumulators
hold, without leakage. ``ctl.eq_run`` acts through ``err.valid``. The tap is
h = sat10((a + 2^13) >> 14). The centre spike sets a = 2^22 (h = 256) for
the real rails of h_xx[c] and h_yy[c] and a = 0 elsewhere. A tap load sets a
= h_load · 2^14.

The centre spike is a stationary point of the CMA cost whenever the Jones
matrix splits each transmitted polarization evenly between the inputs,
whatever the phase of the mix, and only noise then moves the taps. dl_mon
detects such a stay from the output powers and then requests a kick on
``ctl.eq_kick`` (Monitor, Separation Test of ACQ_CMA). A kick mixes the two
output rows of the accumulators. With a_0 and a_1 the accumulators of
outputs X and Y (both inputs, every tap) and t(v) = v - (v >>> 2) per rail,
on the exact sum, the kicks are::

   KICK_REAL   re(a'_0) = sat24(t(re(a_0) - re(a_1)))
               im(a'_0) = sat24(t(im(a_0) - im(a_1)))
               re(a'_1) = sat24(t(re(a_1) + re(a_0)))
               im(a'_1) = sat24(t(im(a_1) + im(a_0)))
   KICK_CPLX   re(a'_0) = sat24(t(re(a_0) - im(a_1)))
               im(a'_0) = sat24(t(im(a_0) + re(a_1)))
               re(a'_1) = sat24(t(re(a_1) - im(a_0)))
               im(a'_1) = sat24(t(im(a_1) + re(a_0)))

that is, the bank is multiplied from the left by 3/4 · [1, -1; 1, 1] or by
3/4 · [1, j; j, 1], a rotation by pi/4 with a gain of 1.06. A real kick
separates the outputs of a real rotation by pi/4 at once, and a complex kick
those of the mix [1, j; j, 1]/sqrt2, which the real kick leaves in place.
Every even mix is at least half separated (a residual rotation of at most
pi/8) after one of the two kicks, and the CMA converges from there.

6.4 Schedule and update delay
-----------------------------

In step q the accumulators take their next value, and in step q + 1 the bank
h = sat10 of those accumulators is on ``coef.taps`` with ``coef.tag`` = q + 1.
The next value in step q is chosen in the following order of priority:

1. ``tap.load_req`` = 1, block q on ``in`` is live and
   ``tap.load_target`` = q + 1: tap load. ``tap.load_done`` pulses in the
   next cycle, and ``coef.load`` is 1 in step q + 1 with ``coef.tag`` =
   q + 1.
2. ``ctl.eq_init`` = 1 in step q: centre spike.
3. ``ctl.eq_kick`` is not KICK_NONE in step q: the kick of section 6.3. The
   update of this step is dropped.
4. Block q on ``in`` is a landing block: the accumulators shift by two
   positions as in section 4.3. The update of this step is dropped.
5. A singularity rebuild is due in step q and ``eq_freeze`` of the update
   of this step (block q + 1 - D) is 0: the X accumulators hold and the Y
   accumulators take the mirror of section 6.7. The update of this step is
   dropped.
6. The update of block n = q + 1 - D, if applied. During a singularity
   discard (section 6.7) only the X accumulators take it.
7. Hold.

So the update of block n is used by block n + D, and a loaded bank is used by
block ``load_target``. This holds in the first D steps after reset as well,
while the error pipeline still carries void blocks and ``coef.load`` is 0
apart from the step after a load. The error of block n is on ``err`` in
step n + D - LAT_GRAD. The LAT_GRAD steps to the bank are the error register
(with the delay-line read), the products summed in groups of four lanes, the
rest of the adder tree (no stage in the reduced build, two in the full
build), the recombination, the normalization, the scaling and the
accumulator.

6.5 Centroid control
--------------------

The bank on ``coef.taps`` in step q (tag q) is evaluated by a pipeline whose
decision register updates in step q + 7, with the settings of the update that
formed the bank (block q - D). For N taps the front half is
c - N/2 + 1 <= m <= c - 1 and the back half c + 1 <= m <= c + N/2 - 1. With
E(m) = re(h)² + im(h)²::

   dom_i  = 0 if sum_window E(h_i0) >= sum_window E(h_i1), else 1
   d      = sum_i ( sum_back E(h_i,dom_i) - sum_front E(h_i,dom_i) )
   over   = |d| > 16·centroid_thresh

A persistence count (8 bits, saturating, reset 0) is updated per evaluation:
0 when the bank was on ``coef.taps`` before step D + 1, ``centroid_en`` = 0, a
hold is active or ``over`` = 0; otherwise count + 1 when the count is not 0 and the last
counted evaluation had the same sign of d, else 1.
When the new count reaches ``centroid_persist``, no request is outstanding and
no hold is active, dl_grad raises ``shift.req`` with:

* ``target`` B = q + 7 + LEAD_K (the block on ``in`` in the decision step
  plus LEAD_K).
* ``dir`` = REPEAT when d > 0 (energy behind the centre), DROP when d < 0.

and clears the count. The request is held until ``done`` or ``reject``. From
the request on, updates of blocks n with n < B <= n + D are discarded, and
evaluations of banks with tag t < B + D are held (count 0), whether the
gearbox executes the request or rejects it. A sustained imbalance therefore
gives one request every D + ``centroid_persist`` + 6 + LEAD_K blocks (196 in
the reduced build with persistence 16). At the landing block B the
accumulators and the active bank shift (sections 4.3 and 6.4), and
``stat.cent_shift`` pulses for one cycle after step B.

6.6 Snapshot
------------

When ``tap.snap_req`` = 1 and ``tap.snap_target`` = q in step q, dl_grad
copies ``coef.active`` in step q + 1, which is the bank used by block q. In
the next cycle ``tap.snap_taps`` holds it, ``tap.snap_seq`` = q and
``tap.snap_done`` pulses.

6.7 Singularity guard
---------------------

Blind adaptation can drive both outputs to the same transmitted
polarization. The 2x2 matrix of the filters is then singular at every
frequency. The guard tests its determinant at zero frequency, which does not
depend on the delay between the two outputs, and rebuilds the Y filters from
the X filters at a named block. The rebuilt bank is the para-unitary
complement of the X row, so its determinant at zero frequency is
|H_00|² + |H_01|² unless the zero fill cuts off part of the X row. A
reference tap near the window edge can cut off most of it, and the rebuilt
bank can then be low again, which leads to a further rebuild after the hold.

**Evaluation.** Every block step evaluates one bank. The bank on
``coef.taps`` in step t (tag t) is evaluated with the settings of the update
that formed it (block t - D), like the centroid evaluation of section 6.5. With W the tap window of N
(section 4.2) and h the 10-bit taps of the bank::

   H_ij = sum_{m in W} h_ij[m]                        (complex, exact)
   det  = H_00·H_11 - H_01·H_10                       (complex, exact)
   P    = sum_ij ( re(H_ij)² + im(H_ij)² )
   low  = 256·( |re(det)| + |im(det)| ) < sing_thresh·P

For a unitary bank |det| = P/2, so a healthy bank gives
256·(|re| + |im|) >= 128·P and any ``sing_thresh`` up to 128 leaves it alone.
A zero bank gives P = 0 and is never low. The test uses no divider, and
every step of it is one multiply or two adder levels.

The main tap of the X row is found from the same bank. Over the on-time
taps of the window, the m in W with m - c even, it is::

   E_X(m) = re(h_00[m])² + im(h_00[m])² + re(h_01[m])² + im(h_01[m])²
   m_r    = the m with the largest E_X(m), the lowest such m on a tie

So m_r reads the on-time sample of the X input, as the main tap c does
(section 4.2), and a mirror about it keeps Y on the symbol centres.

**Decision.** The decision register of the evaluation of tag t updates in
step t + 8. A persistence count (3 bits, reset 0) is set to 0 when the bank
was on ``coef.taps`` before step D + 1, ``sing_en`` = 0, the guard is holding
or ``low`` = 0, and is incremented otherwise. When the new count reaches
SING_PERSIST = 4, the guard decides a rebuild with:

* the rebuild block R = t + 10, the bank of which is the first with the
  rebuilt Y filters,
* the reference tap m_r of the evaluated bank,

and clears the count. From the decision on, evaluations of banks with tag
t' < R + D are held (count 0), and updates of blocks n with
n < R <= n + D are applied to the X accumulators only, while the Y
accumulators hold. Both apply whatever the outcome of the rebuild, so at
most one rebuild is outstanding and the next one is decided on gradients
formed with the rebuilt Y outputs.

**Rebuild.** The rebuild is due in step R - 1, in which the accumulators form
the bank tagged R (section 6.4). Let h be the bank on ``coef.taps`` in that
step (tag R - 1) and W' the tap window of N of the update of that step
(block R - D). Then for every tap m::

   k           = 2·m_r - m
   h'_11[m]    = ( re(h_00[k]),  nsat(im(h_00[k])) )    m in W' and k in W'
   h'_10[m]    = ( nsat(re(h_01[k])), im(h_01[k]) )     m in W' and k in W'
   h'_1j[m]    = 0                                      otherwise

with nsat(v) = min(-v, 511), which differs from -v only at v = -512. So
h_yy[m] = h_xx*[2m_r - m] and h_yx[m] = -h_xy*[2m_r - m], zero-filled where
the mirror leaves the window. The Y accumulators take a = h'·2^14 and the X
accumulators hold, so the bank tagged R holds the X rows of the bank tagged
R - 1 and their mirror. dl_mimo loads it into its active bank in step R by
the rule of section 4.3, so block R is the first block filtered with the
rebuilt Y filters, in the active bank and in the accumulators alike. A tap
snapshot of block R shows it. ``stat.sing_event`` pulses for one cycle after
step R - 1. The monitor counts it in CNT_EQ.SING and sets the sticky
ERR_STATUS.SING, which raises the interrupt when its mask bit is set
(Monitor, Counters and Status Bits).

**Meetings.** A rebuild is cancelled when its step R - 1 carries any of the
following:

* a tap load with target R,
* ``ctl.eq_init``,
* a kick,
* a landing block (block R - 1 is the target of a centroid shift),
* ``eq_freeze`` = 1 for the update of the step.

A cancelled rebuild changes no accumulator by itself, the action of higher
priority in section 6.4 takes place (a frozen step holds), there is no
``stat.sing_event`` and nothing is counted. Its hold and its Y-row discard
stay, so a singularity that persists is rebuilt by a later decision. A
landing at block R or later is no meeting. The shift moves the rebuilt bank
with the rest (sections 4.3 and 6.4), which keeps the mirror relation about
m_r ± 2 apart from the zero fill. A centroid request issued while a
rebuild is outstanding follows section 6.5 unchanged, and its discard of
whole updates takes precedence over the Y-row discard.

7 Tracking
==========

Near convergence with symbols of power ``P = |s|²`` at the equalizer output
and input samples of power ``Px = |x|²``, consider a tap error Δh that mixes
the two polarizations, which is the error that a polarization rotation
causes. The CMA error is then ``e ≈ P·δ/2^16`` with ``δ = Δh·x/256``, and
``E[e·x*] ≈ Δh·P·Px/2^24``. The gradient of section 6.2 is the mean over the
N_samp positions, so the loop gain of this mode per block is::

   k = P·Px / 2^(24 + mu)

in every build and at every N_samp. A tap error along the wanted signal sees
the QPSK term ``s²·δ*`` as well and has the gain 2k. The loop is delayed by D
blocks and is stable while its largest gain stays below π/(2D), that is
2k < 0.030 in the full build (D = 52) and 2k < 0.028 in the reduced build
(D = 56). With QPSK at the CMA radius 0x200 (P = 2^15) and the input at the
AGC target (Px = 2^12), k = 2^(3 - mu) in both builds. An S3 rotation of
100 krad/s turns the Jones matrix by 1e5 · 2.78 ns = 2.78e-4 rad per block of
the full build at 360 MHz, and a first-order loop lags a ramp by rate/k. The
following table gives these figures for the full build.

.. list-table::
   :header-rows: 1
   :widths: 20 20 30 30

   * - mu
     - k per block
     - 2k·D (D = 52)
     - Lag at 100 krad/s
   * - 9
     - 1/64
     - 1.63 (unstable)
     - none
   * - 10
     - 1/128
     - 0.81
     - 0.036 rad
   * - 11
     - 1/256
     - 0.41
     - 0.071 rad
   * - 13
     - 1/1024
     - 0.10
     - 0.28 rad

The bit-true loop of sections 4 to 6 with its input at the output level
(``python3 dv/unit/eq/track.py``, 16 taps, N_samp = 8, D = 56, noise of
4 LSB rms per rail) has k = 2^(6 - mu). At its mu = 13, which is the gain
of mu = 10 in the link, the residual crosstalk under a 100 krad/s rotation
is 0.027 rad, and at the gain of mu = 11 it is 0.050 rad. Without rotation
it stays below 0.004 rad. NORM[8] = 256 is exact, and the largest NORM
rounding error over N_samp = 4..32 is 0.54 %.

The recommended settings are given in the following table for both builds.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Use
     - mu
     - Measured behaviour
   * - Acquisition and every run without fast rotation
     - 11
     - The reduced-build top-level tests of ``make test`` pass on stimulus
       seeds 1 to 4 (D = 56). At mu = 13 the loop is too slow and three of
       them fail on seed 1.
   * - Tracking up to 100 krad/s
     - 10
     - Full build (``make targets``, D = 52), N_samp = 8 to 32 on three
       stimulus seeds: BER 1.09e-3 to 1.38e-3 at rest and a rise of -2.4 %
       to +11.2 % at 100 krad/s. At mu = 11 the BER rose by 18 % on an
       earlier RTL, and at mu = 13 the link loses lock.

The reduced build carries an eighth of the symbols per block, so the same
rotation per symbol is an eighth of the rotation per block. A reduced-build
rotation of 12.5 krad/s matches the full build at 100 krad/s per symbol.

8 Reset
=======

The datapath reset clears the accumulators, the active bank, the centroid
count, hold and request, the singularity count, hold, discard and due
rebuild, the pending snapshot and load (no done follows), the valid flags of
every pipeline and the delay-line fill count. Every register
that holds a sideband, a block number or a per-block setting is cleared as
well, so a void block left in a pipeline after reset has ``sb.live`` = 0.
Blocks with ``live`` = 0 take part in no configuration match, bank load,
landing, snapshot or delay-line write, and give ``err.valid`` = 0. Data
registers are not reset, so the data of void blocks on ``out`` and ``err``
is unspecified.

9 Assertions and proof
======================

The checkers assert the following:

* dl_mimo: ``out.sb.seq`` equals the block number on ``in`` LAT_MIMO steps
  earlier.
* dl_err: ``err.seq`` equals the block number on ``cpr`` LAT_ERR steps
  earlier.
* dl_grad: ``coef.tag`` equals the block on ``in`` whenever ``coef.load`` is
  1, an update of block n is applied only in the step with ``in`` at
  n + D - 1, the stored block number matches a valid error, ``shift.req``
  holds target and direction until ``done`` or ``reject``, at most one
  request is outstanding, and a landing block only arrives as the target of
  the last request.
* dl_grad singularity guard: at most one rebuild is outstanding, the Y rows
  of the bank on ``coef.taps`` in the cycle after a rebuild step equal the
  mirror of its X rows (section 6.7), and ``stat.sing_event`` pulses exactly
  after a rebuild step.
* dl_grad pruning: in every cycle both operands of every multiplier of a
  lane outside P(b) and every sample operand of a tap outside the window are
  zero, the operands of a lane outside the positions in two consecutive
  cycles hold, and exactly N_samp lanes take part.
* Gated banks: the active bank of dl_mimo, the accumulators and the
  snapshot of dl_grad stay unchanged in the step after their gate enable
  (section 10) is 0.

A SymbiYosys proof of the formal build shows that the schedule of dl_grad
puts the update of block n into the bank tagged n + D and that dl_mimo loads
that bank in step n + D, with the block numbers of ``in`` and ``err`` assumed
to step together at a distance of D - LAT_GRAD.

10 Clock gating
===============

The banks that load only on a bank change, an update or a block step are
clocked through the clock-gate wrapper dl_clkgate, whose enable is latched
while the clock is low. The gated banks are listed in the following table.

.. list-table:: Gated banks
   :header-rows: 1
   :widths: 22 38 40

   * - Unit
     - Bank
     - Gate enable
   * - dl_mimo
     - Active bank A
     - Step with a bank load or a landing block
   * - dl_mimo, dl_grad
     - Window registers (tail, history and held block)
     - Step
   * - dl_grad
     - Accumulators
     - Step with a tap load, ``eq_init``, a kick, a landing block, a singularity
       rebuild or an applied update
   * - dl_grad
     - Singularity evaluation registers (sums, products, reference tap)
     - Step with ``sing_en`` set for the bank entering the evaluation or for
       an evaluation in flight
   * - dl_grad
     - Snapshot (``tap.snap_taps``, ``tap.snap_seq``)
     - Step with an armed snapshot
   * - dl_err
     - Error stages without a reset
     - ``cpr.step``

A bank with a reset has its gate enabled while ``rst_n`` is 0, so the
synchronous reset still reaches it. The test enable of every gate is tied
to 0.

In simulation, lint and ``make elab`` the wrapper is a latch, open while the
clock is low, and an AND gate. The synthesis configuration defines
``DL_ICG_ASAP7``, and the wrapper then places the library's integrated
clock-gate cell (ICGx1_ASAP7_75t_R, pins ``CLK``, ``ENA``, ``SE`` and
``GCLK``) with the test enable on ``SE``.

The gates are built when ``CLOCK_GATING`` in dl_pkg is 1, which is the
default. With the define ``DL_NO_CLOCK_GATING`` every bank is clocked by
``clk`` and loads under its enable, and the two builds give the same outputs.
The testbench of every unit with gated banks runs in both builds (for
example ``unit_eq`` gated and ``unit_eq_ungated`` ungated), each compared with
the bit-true model where the testbench has one, and the top-level tests run
the gated build. The singularity guard is checked against its formulas by
``unit_grad_sing`` and ``unit_grad_sing_ungated`` in the reduced build and by
``unit_grad_sing_full`` in the full build. The reduced top-level smoke test also runs on the ungated
build (``top_smoke_ungated``, built by ``make top-build-reduced_ungated``), and
its LLR beats, input and snapshot files are identical to those of
``top_smoke``. The gated banks of the other units are listed in their own
sections.
