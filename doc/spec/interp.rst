=====================================
Interpolator, gearbox, elastic buffer
=====================================

dl_interp takes the corrected sample blocks of dl_ingress and the strobes of the
timing NCO in dl_ted, and computes the interpolants with a six-tap Farrow
structure. The interpolants go back to dl_ted for its timing error detector and
on to the gearbox. The gearbox pairs them into symbols (one on-time and one
midpoint sample per polarization), executes symbol-shift requests, and writes
the symbols into an elastic buffer of four blocks. The buffer releases a block
of SYMBOLS symbols (LANES samples per polarization) in every cycle in which one
full block is buffered, and each released block starts the symbol-domain step.

The front of the unit runs on the sample step (``in.step``). The write side of
the elastic buffer also moves on the sample step, and the read side runs every
cycle. Below, S stands for SYMBOLS (32 in the full build, 4 in the
reduced build and 2 in the formal build) and L for LANES.

1 Ports
=======

The unit connects to its neighbours as listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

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
     - ``dl_smp_if.dst``
     - Corrected input block, ``agc_gain`` and ``cfg_mark``. ``in.step`` is
       the sample step of the unit.
   * - ``nco``
     - ``dl_nco_if.dst``
     - Strobe count, base, mu, on-time flag and lock metric for the input
       block on ``in`` in the same cycle.
   * - ``itp``
     - ``dl_itp_if.src``
     - Compacted interpolants, their count and on-time flag, to dl_ted.
   * - ``out``
     - ``dl_blk_if.src``
     - Released block (``data``) and its sideband (``sb``).
   * - ``rel_next``
     - output
     - A block is released at the end of this cycle. The top registers it
       into the symbol step.
   * - ``shift_frame``
     - ``dl_shift_if.gbx``
     - Symbol-shift request from dl_frame (``sb.shift_taps`` = 0).
   * - ``shift_eq``
     - ``dl_shift_if.gbx``
     - Symbol-shift request from dl_grad (``sb.shift_taps`` = 1).
   * - ``form``
     - ``dl_form_if.gbx``
     - Block starts and the last released block.
   * - ``cfg_if``
     - ``dl_cfg_if.unit``
     - Not used. The unit has no run-time setting.
   * - ``stat``
     - ``dl_stat_if.interp``
     - Slip and shift events.

2 Farrow interpolator
=====================

2.1 Window
----------

For input block k the unit forms the window w[i] = x[k·L - 5 + i] for i = 0 to
L+4, separately for each polarization and rail. The first five entries are the
last five samples of the previous input block, held in a history register that
is cleared by reset. The remaining L entries are ``in.data[pol][lane]``.

The interpolant for base p and fraction μ lies between w[p+2] and w[p+3], at
stream position k·L - 3 + p + μ. The NCO describes the instant k·L - 2 + p + μ
(Timing recovery, section 3.1), so every interpolant is the signal one input
sample earlier than the NCO instant. The constant delay closes inside the
timing loop and only adds one input sample to the latency.

2.2 Kernel
----------

The interpolator is a six-tap Farrow structure whose four branches are
constant-coefficient FIRs over w[p] to w[p+5]. The coefficients are fitted by
least squares over the band \|f\| ≤ 0.3125 of the sample rate (the signal band
of RRC 0.25 at 2.0 samples per symbol) and a uniform μ, and rounded to
integers C_j[t] with the scale 2^6. For every base position p = 0 to L-1 the
branches are

.. code-block:: text

   Bj = sum over t = 0..5 of C_j[t]·w[p+t]        j = 0, 1, 2, 3

and the interpolant is y = (B0 + μ·(B1 + μ·(B2 + μ·B3)))/64. The coefficients
are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Branch
     - t = 0
     - t = 1
     - t = 2
     - t = 3
     - t = 4
     - t = 5
   * - C_0
     - 0
     - 0
     - 64
     - 0
     - 0
     - 0
   * - C_1
     - 11
     - -48
     - -8
     - 65
     - -25
     - 8
   * - C_2
     - -14
     - 71
     - -110
     - 53
     - 2
     - -5
   * - C_3
     - 3
     - -23
     - 54
     - -54
     - 23
     - -3

B0 is therefore 64·w[p+2], and the unit carries it as the sample w[p+2]. The
other branches are exact signed integers, with the widths in the following
table for samples from -512 to 511.

.. list-table::
   :header-rows: 1
   :widths: 15 25 20 40

   * - Branch
     - Largest magnitude
     - Width
     - Carried as
   * - B0
     - 32,768
     - 10 bits
     - w[p+2]
   * - B1
     - 84,399
     - 18 bits
     - B1
   * - B2
     - 130,434
     - 18 bits
     - B2
   * - B3
     - 81,840
     - 18 bits
     - B3

The interpolation error of this table, as a power ratio to a flat signal over
the band, is 43.3 dB below the signal on average over μ and 41.0 dB below at
the worst μ. The unquantized fit gives 44.4 dB and 41.5 dB. The table and
these figures come from ``dv/model/interp_kernel.py fit``, which also writes
the constant package ``dl_interp_kernel_pkg`` of the RTL.

2.3 Lane select
---------------

Output lane m (0 to L+1) takes the branches at p = ``nco.base[m]``. Because the
NCO step lies between just under 1.0 and 1.2549, the select of lane m covers only
p from max(0, m-1) to min(L-1, m + floor(m/4) + 2). A base outside that range
selects zero branches, so the interpolant is zero. An assertion flags it for
lanes below ``nco.count``.

2.4 Horner evaluation
---------------------

Let M be ``nco.mu[m]`` as an unsigned integer (MU_W = 10 bits, μ = M/1024).
Every product is a signed multiply by M, and each step adds its rounding
constant before one arithmetic right shift, so each step rounds once. The
evaluation keeps the six fractional bits of the coefficient scale until the
last step and is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 12 58 15 15

   * - Step
     - Value
     - Width
     - Stage
   * - A2
     - (B2·2^10 + B3·M + 2^9) >>> 10
     - 19 bits
     - 3
   * - A1
     - (B1·2^10 + A2·M + 2^9) >>> 10
     - 18 bits
     - 4
   * - Y
     - (w[p+2]·2^16 + A1·M + 2^15) >>> 16
     - 11 bits
     - 5
   * - y
     - Y saturated to [-512, 511]
     - 10 bits
     - 6

The real and imaginary rails of both polarizations are interpolated
independently with the same M. No intermediate value can overflow its width.
For samples from -512 to 511 the magnitudes stay below 130,436 for A2, 90,370
for A1 and 811 for Y (the sums of the absolute weights of the samples at the
worst M times 512, plus the rounding).

2.5 Pipeline
------------

Stage 1 registers the products of the coefficients with the window in pairs of
taps (t = 0 and 1, 2 and 3, 4 and 5), which leaves three partial sums per
branch and input position. Stage 2 adds the partial sums and selects the
branches of each output lane. Stages 3 to 5 evaluate the Horner steps and
stage 6 saturates. Every stage loads on the sample step.

2.6 Interpolant output
----------------------

The interpolants of the nco fields of sample step k appear on ``itp`` in sample
step k+6 and hold until the next step. ``itp.data[pol][m]`` holds interpolant m
for m below ``itp.count``, and lanes from ``itp.count`` upwards are zero.
``itp.count`` and ``itp.on_time`` are ``nco.count`` and ``nco.on_time`` of step
k. The pairing stage takes the interpolants from the same registers in the
same step.

3 Symbol pairing
================

The gearbox works on symbols. A symbol holds one on-time and one midpoint
sample per polarization, in this order. The pairing stage keeps at most one
on-time sample (the held sample) from an earlier step. For a step with count
n > 0 and on-time flag o it forms the sample list s as follows:

* o = 1: s is lanes 0 to n-1. A held sample, which the NCO contract rules out,
  is discarded.
* o = 0 with a held sample: s is the held sample followed by lanes 0 to n-1.
* o = 0 without a held sample: s is lanes 1 to n-1. This discards the leading
  midpoint after reset, so the stream starts on an on-time sample. After the
  first symbol the NCO contract rules this case out.

Symbol i is (s[2i], s[2i+1]). If len(s) is odd, its last sample becomes
the held sample. A step with n = 0 changes nothing. A step therefore yields up
to S+1 symbols, u[0] to u[N-1] with N = floor(len(s)/2). Pairing takes one sample
step, so the symbols of the nco fields of step k reach the gearbox write in
step k+7.

4 Gearbox and elastic buffer
============================

4.1 State
---------

The elastic buffer holds 4·S symbols in four slots of S symbols. Block B of the
output stream occupies stream positions B·S to B·S + S - 1 and lives in slot
B mod 4. The gearbox state is listed in the following table. Every register is
cleared by reset.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Register
     - Width
     - Meaning
   * - ``off``
     - log2(S) bits
     - Symbols already written into the block being formed.
   * - ``wslot``
     - 2 bits
     - Slot of the block being formed.
   * - ``nb``
     - 16 bits
     - Sequence number of the next block to start.
   * - ``fill``
     - log2(4·S)+1 bits
     - Symbols in the buffer, 0 to 4·S.
   * - ``rslot``
     - 2 bits
     - Slot of the next block to release.
   * - ``last``
     - one symbol
     - Last symbol written, used by a repeat.

4.2 Write step
--------------

In each sample step the gearbox writes the symbols u[0] to u[N-1] of that step.
It first computes ``need``, the number of symbols still missing from the block
being formed, as 0 when ``off`` = 0 and S - ``off`` otherwise. The symbol that
would be at stream position nb·S is u[need]. An accepted shift request for
block T hits in this step when T - nb (16-bit) is 0 or 1 and its index
idx = need + (T - nb)·S satisfies both idx < N and idx < space (below). The
request of ``shift_frame`` is tested first, and a ``shift_eq`` request hits
only when the other does not. A request that does not hit waits for a later
step. The written list v is then formed as follows:

* No hit: v = u, w = N.
* Drop: v is u without u[idx], w = N - 1. u[idx] is the dropped symbol.
* Repeat: v is u with r inserted before u[idx], w = N + 1, where r is ``last``
  when idx = 0 and u[idx-1] otherwise.

With R = 1 when a block is released in this cycle (section 4.3), the space
is 4·S - ``fill`` + R·S. The gearbox writes the first kept = min(w, space)
symbols of v at stream positions from the current one, and the remaining
lost = w - kept symbols are the slip of this step. The state then moves as
follows:

* ``off`` + kept gives the new ``off`` (modulo S) and the number of slots that
  ``wslot`` advances.
* starts = [kept > need] + [kept > need + S] blocks start in this step, and
  ``nb`` advances by starts.
* ``fill`` becomes ``fill`` + kept - R·S.
* ``last`` becomes v[kept-1] when kept > 0.

A step starts block B when the first symbol of B is written by that step. Up to
two blocks start in one step. A drop whose removed symbol is the last symbol of
its step is executed in that step, but block T then starts in a later step.

4.3 Release
-----------

``rel_next`` is high in every cycle in which ``fill`` ≥ S, with or without a
sample step. At the end of that cycle the block in slot ``rslot`` and its
sideband load the output registers, ``rslot`` advances and ``fill`` drops by S.
The top registers ``rel_next`` into ``out.step``, so ``out.data`` and ``out.sb``
are valid in the cycle in which ``out.step`` is high and hold otherwise. A
write may fill the slot that is released in the same cycle, because the output
register takes the old content. The buffer never underflows and never holds
more than 4·S symbols.

Symbol j of a released block occupies lanes 2j (on-time) and 2j+1 (midpoint)
of ``out.data[pol]``.

4.4 Slips
---------

A slip is the loss of the ``lost`` symbols at the end of a step whose write
would exceed four blocks. Only whole symbols are lost. The slip is reported in
three places:

* ``stat.eb_slip`` pulses for one cycle after the step, with
  ``stat.eb_slip_syms`` = lost saturated to 255.
* The block that holds the first symbol written after the loss gets
  ``sb.slip`` = 1 and adds lost to ``sb.slip_syms``, saturating at 255.
* The released stream skips exactly the lost symbols.

A write that loses symbols leaves exactly 4·S symbols in the buffer, so the
write position is then on a block boundary and the marked block is always the
next block to start (nb of the new state). Note that the marked block is the
block in which the discontinuity lies, and it leaves the buffer after the four
blocks that were already full.

5 Block sideband
================

Each block gets its sideband when it starts. The fields of ``out.sb`` are
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``live``
     - 1 on every released block. The output register holds 0 from reset
       until the first release.
   * - ``seq``
     - Block sequence number. 0 for the first block after reset, then +1 per
       block, wrapping at 16 bits.
   * - ``slip``, ``slip_syms``
     - Slip marking, section 4.4.
   * - ``shift``
     - SHIFT_DROP or SHIFT_REPEAT on the block named by an executed request,
       SHIFT_NONE otherwise.
   * - ``shift_taps``
     - 0 for a request of ``shift_frame``, 1 for ``shift_eq``, 0 without a
       shift.
   * - ``dropped``
     - For a drop, the dropped symbol as ``dropped[pol][0]`` (on-time) and
       ``dropped[pol][1]`` (midpoint). Zero otherwise.
   * - ``smp_cfg``
     - Marks the first block built wholly from new sample-domain settings,
       section 5.1.
   * - ``agc_gain``
     - ``in.agc_gain`` of the input block whose symbols are written by the
       step that starts the block. That input block was on ``in`` seven sample
       steps before the write (section 3).
   * - ``ted_lock``
     - ``nco.lock`` presented with that same input block.
   * - ``fo_final``
     - 0. The field is the lowest bit of ``blk_sb_t`` and is set by dl_foe
       (Carrier Recovery, Settled-frequency tag).

5.1 Settings mark
-----------------

``in.cfg_mark`` flags the first input block processed with new sample-domain
settings. The interpolants computed in the step of a flagged block still use
five samples of the block before it. A symbol is called new when its on-time
interpolant was computed in a step after the latest flagged step. For a
repeated symbol this is the step of its original. A held sample or a
``last`` symbol loses its newness when a flagged step passes while it waits.

A flag arms the mark. The first block that starts after the flag and whose
first symbol is new gets ``sb.smp_cfg`` = 1, and the mark is then disarmed.
Every later symbol of that block is new as well. A second flag before the mark
restarts the wait.

6 Symbol-shift requests
=======================

6.1 Handshake
-------------

A requester raises ``req`` with ``target`` and ``dir`` and holds them until
``done`` or ``reject`` pulses for one cycle. The pulse comes at least one cycle
after ``req`` rises. ``req`` is ignored in the cycle of the pulse, so the
requester may drop it or present its next request from the following cycle.
Each port holds at most one accepted request.

6.2 Acceptance
--------------

A request is new in a cycle in which ``req`` is high, the port holds no
accepted request and neither ``done`` nor ``reject`` is high. A new request is
accepted or rejected in that cycle, and a reject pulses one cycle later.
Let nb' be nb plus the blocks that start in that cycle. The request is
rejected when any of these hold:

* ``dir`` is neither SHIFT_DROP nor SHIFT_REPEAT.
* T is not at least one block beyond nb', that is seq_ge(T, nb' + 1) is
  false. This keeps a request off the block whose start is next, which may
  already carry an executed drop.
* For ``shift_eq`` only: ``shift_frame`` holds or takes in the same cycle an
  accepted request whose target differs from T by -1, 0 or +1.

When ``shift_frame`` takes a request whose target differs by at most one from
an accepted ``shift_eq`` request that does not execute in that cycle, the
``shift_eq`` request is rejected at that point. So ``shift_frame`` wins every
conflict, and the two accepted targets always differ by two or more, which
keeps at most one shift in a step.

6.3 Execution
-------------

An accepted request executes in the step in which it hits (section 4.2), and
``done`` and ``stat.shift_done`` pulse in the next cycle. Block T starts in the
step of the hit and carries the shift in its sideband. The one exception is a
drop of the last symbol of a step, after which block T starts with the next
symbol written and still carries the shift. Every accepted request executes,
because block T cannot start without a hit. A slip in the step of the hit can
only lose symbols after the first symbol of T.

7 Formation interface
=====================

The ``form`` outputs are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Signal
     - Value
   * - ``start_cnt``
     - Blocks started by the write of the previous sample step (0, 1 or 2).
   * - ``start_seq``
     - Sequence number of the first of them (nb before that write).
   * - ``rel_seq``
     - ``seq`` of the last released block, valid from the cycle after
       ``rel_next``.
   * - ``rel_valid``
     - At least one block has been released since reset.

``start_cnt`` and ``start_seq`` change only at a sample step, so a sample-domain
stage that applies settings at ``step`` with a target among them does so once.

8 Status
========

The unit drives the status outputs listed in the following table. Each is a
registered pulse.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Signal
     - Value
   * - ``eb_slip``
     - A step lost symbols to overflow.
   * - ``eb_slip_syms``
     - Symbols lost in that step, saturated to 255. Zero without a slip.
   * - ``shift_done``
     - A shift request executed.

9 Latency
=========

The interpolants of input block k leave on ``itp`` in sample step k+6 and are
written into the buffer in step k+7. A block completed by that write is
released in the following cycle when no other full block waits. At 2.0 samples
per symbol without gaps, the block that holds the last symbol of input block k
is then on ``out`` (``out.step`` high) nine cycles after input block k was on
``in``, within LAT_INTERP = 18.

Every full block that waits adds one cycle. A wait builds up when a step
writes more than S symbols (a step below 2.0 samples per symbol or a repeat)
and is removed by a cycle without a sample step, so without input gaps it
persists. With gaps the latency in sample steps to the buffer write is fixed,
and the release follows in the first cycle in which the block is full and
earlier blocks have left.

9.1 Rates above 2.0 samples per symbol
--------------------------------------

Above 2.0 samples per symbol a sample step writes ``count/2`` symbols, on
average ``2·S/sps`` and so fewer than a block. A block is then completed, and
the symbol domain steps, in about ``2/sps`` of the cycles, in a pattern set by
the NCO residual. A symbol waits in the buffer until the step that completes
its block, which is the step of its write or one of the next two steps,
because every step writes at least ``0.79·S - 0.5`` symbols at S_MAX. The
latency from an input sample to its LLR therefore cannot be fixed in cycles
at these rates. The following parts of it are fixed at every rate and in
every mode:

* From input block k to the write of its symbols into the buffer,
  LAT_INGRESS + 7 sample steps.
* From the release of a block to its LLRs, the latency in symbol steps of the
  symbol units (Overview, unit latency table), the same as at 2.0 samples per
  symbol.

A step writes at most S symbols above 2.0 samples per symbol, and S + 1 with
a repeat, so a full block waits for another only after a repeat, and
otherwise the release follows the completing step by one cycle.

Without input gaps the latency in cycles of a symbol is bounded by its
latency ``L_2`` at 2.0 samples per symbol, in the same mode and at the same
position in the superframe packing, as follows:

``L_2 - 2 <= latency <= ceil(L_2 · sps/2) + 5``

The upper bound allows ``sps/2`` cycles per symbol step and two more steps of
waiting in the buffer. Every cycle without a sample step while a symbol is in
flight can add one cycle to its latency, so with input gaps only the fixed
step counts above hold. The top-level latency test runs without gaps and
checks at every rate that every symbol meets this bound and at most 200
cycles, and at exactly 2.0 samples per symbol that the latency of each
position is constant.

10 Reset
========

Reset clears the history, all counts and flags of the pipeline, the held
sample, the gearbox state, the sideband (``out.sb`` becomes zero, so ``live``
= 0), the pending mark and the accepted requests. Blocks in the buffer are
lost and nothing is released during reset. The first block after reset has
``seq`` = 0. Data registers of the datapath are not reset, because a reset
count of zero keeps them from being used.

11 Checks
=========

The bound checkers assert the following invariants in simulation:

* ``fill`` ≤ 4·S, and ``rel_next`` only with ``fill`` ≥ S.
* A write that loses symbols fills the buffer exactly and ends on a block
  boundary.
* The write position minus the read position equals ``fill`` modulo 4·S.
* Symbols in plus repeats minus drops minus lost equals symbols released plus
  ``fill``.
* ``done`` and ``reject`` never pulse together, ``done`` only for an accepted
  request, and at most one request executes per step.
* The target and direction stay stable while a request waits.
* ``nco.count`` ≤ L+2 and every base below ``nco.count`` is inside the lane's
  select range.
* The on-time flags alternate as the NCO contract states.

The gearbox (dl_interp_gbx with its pairing and request stages) is also
checked with SymbiYosys at the formal size (L = 4, S = 2). The harness feeds
interpolants whose values count the strobes, with lane 0 on time for even
strobe numbers, and requesters that hold a request until it is answered, with
targets at most 32 blocks ahead. The proof tasks are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 12 26 62

   * - Task
     - Kind
     - Properties
   * - ``prove``
     - unbounded (PDR)
     - Fill at most 4·S, pointer and fill agree, the symbol balance, release
       only when full, slips only when the buffer is full and only on a block
       boundary, one answer per request, ``done`` only after a hit, one hit
       per step, and the strobe contract of the pairing stage.
   * - ``seq``
     - unbounded (k-induction, k = 6)
     - The properties of ``prove`` except the strobe contract, and that
       accepted targets stay two or more apart and never fall behind the next
       block to start.
   * - ``plain``
     - bounded, 15 cycles
     - Every property above and the order check of the released stream,
       without shift requests.
   * - ``bmc``
     - bounded, 13 cycles
     - Every property above and the order check, with shift requests.

The order check takes each released symbol, the dropped symbol of a drop and
the copy of a repeat, and requires that the symbol numbers advance by one
except for gaps whose total equals ``slip_syms``. Symbols are numbered modulo
8 in the check, and the symbol balance covers runs that the numbering cannot
tell apart. The bounded tasks start the data registers at zero. The tasks run
with ``dv/formal/interp/run.sh <build folder>``.

12 Clock gating
===============

The Farrow stages and the pair registers load only on the step, and each
elastic buffer slot only when a step writes into it, so their clocks are
gated. The gated banks are listed in the following table.

.. list-table:: Gated banks of dl_interp
   :header-rows: 1
   :widths: 22 38 40

   * - Module
     - Bank
     - Gate enable
   * - dl_interp_farrow
     - Partial sums, branches with lane select and Horner stages
     - Step
   * - dl_interp_pair
     - Pair registers
     - Step
   * - dl_interp_gbx
     - Elastic buffer slot q (one gate each)
     - Symbols written (``off`` below ``total``) and slot q within three of ``wslot``

The lane compares of the buffer still pick the symbols that a write
changes, so a slot gate only has to be open whenever a write can reach the
slot. The proofs of section 11 step every register on one clock, so they
read the design with ``DL_NO_CLOCK_GATING``. The gearbox state, the history
with its reset and the request handshake run on ``clk``.
