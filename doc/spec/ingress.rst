=======
Ingress
=======

dl_ingress is the first unit of the sample domain. It captures one input block
of LANES samples per polarization, removes the DC offset of every rail,
corrects the IQ gain and phase imbalance, both with blind estimates common to
the lanes of a polarization, aligns the two polarizations in time, and
scales both polarizations with one common AGC gain. The output is a block of
10-bit complex samples per lane and polarization. Once dl_frame has locked,
the DC and IQ estimates leave out the blocks near the superframe header, and
at the first lock after a reset the DC estimate shortens its leak for a
while. The unit has a fixed latency of LAT_INGRESS = 14 sample
steps.

1 Ports
=======

The unit connects to the top level and to its neighbours as listed in the
following table.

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
   * - ``in_valid``
     - input
     - An input block is present on ``in_data``. There is no ready.
   * - ``in_data``
     - input, IN_DATA_W bits
     - Input block, packed as in section 2.
   * - ``out``
     - ``dl_smp_if.src``
     - Corrected block (``data``), applied gain (``agc_gain``) and
       configuration mark (``cfg_mark``).
   * - ``form``
     - ``dl_form_if.smp``
     - Block starts of the gearbox, for named-block settings.
   * - ``cfg_if``
     - ``dl_cfg_if.unit``
     - Committed configuration and its target block.
   * - ``ctl``
     - ``dl_ctl_if.smp``
     - Acquisition control ``agc_run`` and its target block.
   * - ``stat``
     - ``dl_stat_if.ingress``
     - AGC gain, AGC settled flag and IQ estimates (outputs). Superframe lock
       ``sf_valid`` and superframe start ``sf_seq`` of dl_frame (inputs,
       section 6.3).

2 Input block
=============

An input block is accepted in every cycle in which ``in_valid`` is high and
``rst_n`` is high. It is written into the input register in that cycle and moves
on at the next sample step (``out.step``, the registered ``in_valid``). Blocks
offered while the datapath is in reset are discarded.

Lane *l* (0 is the earliest sample) occupies ``in_data[32*l +: 32]``. The
following table gives the fields of one lane. Every field is an 8-bit two's
complement number.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Bits of the lane
     - Field
   * - [7:0]
     - X in-phase (I)
   * - [15:8]
     - X quadrature (Q)
   * - [23:16]
     - Y in-phase (I)
   * - [31:24]
     - Y quadrature (Q)

In the equations below, x denotes one 8-bit rail (I or Q) of one lane and one
polarization, and the index n counts accepted blocks from 0 after reset. The
stream index of lane *l* of block n is j = n·LANES + *l*.

3 Pipeline
==========

Sample steps are counted from 1 after reset, and every step takes one block out
of the input register, so block n leaves it in step s(n) = n+1. Block n is held
by pipeline stage k after step s(n)+k-1. Stage 14 is the output register, so block n is
presented on ``out`` in the steps after step s(n)+13 and is taken by dl_interp in
step s(n)+14. The following table lists the stages.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Operation
   * - 1
     - Input rails, lane sums of the DC estimate in groups of eight
   * - 2
     - DC subtraction, lane sum of the DC estimate
   * - 3
     - Product φ·I, read of the IQ estimates
   * - 4
     - Phase correction Q1
   * - 5
     - Product (512 + γ)·Q1
   * - 6
     - Gain correction Q2
   * - 7
     - Integer skew shift
   * - 8
     - Fractional-delay products
   * - 9
     - Fractional-delay adder tree
   * - 10
     - Fractional-delay sum, rounding and saturation
   * - 11
     - Product with the AGC gain
   * - 12
     - Output rounding and saturation
   * - 13, 14
     - Delay registers, stage 14 drives ``out.data``

Every register of the unit is reset to zero unless a different reset value is
given, data registers included. After reset the pipeline therefore presents
zero blocks on ``out`` until block 0 reaches stage 14, with ``cfg_mark`` low and
``agc_gain`` = 0.
Each block carries a valid bit through the pipeline, and the loops (DC, IQ,
AGC) and the AGC settled counter update only for valid blocks, so the zero
blocks that follow a reset never reach any estimate.

4 Settings
==========

The sample-domain settings are held in an active copy of ``cfg_t`` (a
``dl_cfg_stage`` with SAMPLE = 1). After reset the active copy equals
``cfg_if.cfg``. In a sample step in which ``cfg_if.smp_pend`` is high and the
gearbox starts block ``cfg_if.target`` (``seq_in(form.start_seq, form.start_cnt,
cfg_if.target)``), the active copy loads ``cfg_if.cfg`` at the end of the step.
The control ``agc_run`` is handled the same way: its active value loads
``ctl.agc_run`` after reset and at the end of a step in which ``ctl.smp_pend`` is
high and the gearbox starts block ``ctl.smp_target``.

Every block takes a copy of the active settings and of the active ``agc_run``
when it leaves the input register, and that copy travels with the block. Every
operation on block n, including the loop updates computed from it, uses the
settings of block n. The first block that leaves the input register after the
active settings changed carries ``cfg_mark`` = 1, and the mark appears on
``out.cfg_mark`` while that block is presented. A change of ``agc_run`` alone
sets no mark.

The following table lists the fields of ``cfg_t`` used by the unit.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Field
     - Width
     - Use
   * - ``dc_en``
     - 1
     - Subtract the DC estimate.
   * - ``dc_shift``
     - 4
     - Leak shift of the DC estimate.
   * - ``iq_en``
     - 1
     - Enable IQ correction and estimation.
   * - ``iq_freeze``
     - 1
     - Hold the IQ estimates.
   * - ``iq_override``
     - 1
     - Use ``iq_gain`` and ``iq_phase`` in every lane.
   * - ``iq_shift``
     - 4
     - Step shift of the IQ estimates.
   * - ``iq_gain[p]``
     - 10, signed
     - Gain correction γ of polarization p, LSB 2^-9.
   * - ``iq_phase[p]``
     - 10, signed
     - Phase correction φ of polarization p, LSB 2^-9.
   * - ``skew``
     - 9, signed
     - Delay of Y relative to X, LSB 1/16 sample.
   * - ``agc_freeze``
     - 1
     - Hold the AGC gain.
   * - ``agc_target``
     - 16
     - Target of the measured power P.
   * - ``agc_shift``
     - 4
     - Loop shift of the AGC.
   * - ``pilot_period``, ``pilot_groups``
     - 8 each
     - Superframe length for the zones of the DC and IQ estimates (section
       6.3).

Polarization index p is 0 for X and 1 for Y here and in ``out.data[p][l]``.

5 DC removal
============

The DC offset of the front end belongs to one converter rail, so every
polarization and rail has one DC estimate m, common to all lanes. It is a
signed 24-bit register with 16 fractional bits (the mean times 65536). With x
the 8-bit input of the rail in one lane, stage 2 computes for every lane

.. code-block:: text

   y = dc_en ? (65536·x - m + 8192) >>> 14 : 4·x

where ``>>>`` is an arithmetic shift right (floor). The result y is an 11-bit
signed number with two fractional bits (LSB 1/4 of the input LSB) and lies
within -1020 to +1020.

Stage 1 adds the rail over groups of eight lanes and stage 2 adds the groups,
which gives the lane sum X of block n. The sum and ``dc_shift`` of block n wait
in the delay stages D3 to D24 beside the IQ path until the zone flag z(n) and
the flags ρ(n) and κ(n) of section 5.1 are known. The estimate is updated in
step s(n)+24 as

.. code-block:: text

   e      = min(g, dc_shift of block n)
   m_next = m - (m >>> e) + ((65536·X) >>> (e+c))

where c = log2(LANES), m is the estimate before the update and g is the
growth shift of section 5.1. The update is skipped when z(n) = 1, and it is
made for every other valid block, whatever ``dc_en`` is. Before the first
lattice starts z(n) = 0, so every block is used. Because the update of block n
is written in step s(n)+24 and the estimate is read in stage 2, block n is
corrected with the estimate that contains the updates of blocks 0 to n-24
(those among them with z = 0). The estimate never leaves the range -2^23 to
127·65536, so no saturation is needed.

5.1 Leak gear at the first lock
-------------------------------

At the first lock after reset the estimate normally keeps its value and only
the speed at which it learns changes. Two registers set the leak. The growth
shift g (4 bits, reset 15) limits the leak shift, and the update count u (14
bits, reset 0) counts the updates made at the present g. The gear flag of
block n is ρ(n) = r(s(n)+22) and its clear flag is κ(n) = q(s(n)+22), where
r(t) and q(t) are the flags of step t given in section 6.4.

In step s(n)+24 the unit works in the following order:

1. If ρ(n) = 1 and κ(n) = 0, g and u take G1 and 0, and m keeps its value.
   If ρ(n) = 1 and κ(n) = 1, m, g and u take 0, 10 and 0.
2. If block n is valid and z(n) = 0, m is updated as in section 5 with the g
   of step 1. Then, if g < 15, u increments, except that when u is 2^g - 1 g
   increments and u returns to 0 instead. So u never holds 2^g.

The first growth shift of a kept estimate is G1 = 9 - log2(LANES), so its
first gear spans 2^G1·LANES = 512 samples of a rail in every build. The
following table gives it per build.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Build
     - G1
     - Updates in the first gear
   * - Full (LANES = 64)
     - 3
     - 8
   * - Reduced (LANES = 8)
     - 6
     - 64
   * - Formal (LANES = 4)
     - 7
     - 128

After the first lattice g stays at each value for 2^g updates and stops at
15. The shift e follows g until it reaches ``dc_shift``. Before the first
lattice g = 15, so e = ``dc_shift``. A later lock replaces the lattice but
does not set the gear again, because the zones have kept the header out of
the estimate since the first lattice started. A datapath reset clears the
lattice, the gear and the mean, so the next lock sets the gear again.

Before the lock every block feeds the estimate, so it holds the front-end
offset and, on a steady carrier phase, the share of the mean of the known
symbols among all symbols. A kept estimate keeps the offset corrected through
the lock, and the short leak then replaces the known-symbol share with the
mean of the used blocks. That share falls by a factor of about 2.7 in every
gear, so to 5 % within the first three gears (7·2^G1 updates). For a rail
with an RMS of σ input LSB at two samples per symbol, the standard deviation
of the estimate is about σ/sqrt(LANES·2^g) while e = g, which is σ/22.6 in
the first gear (1.4 LSB at σ = 32) in every build, and it halves every two
gears.

The estimate is cleared instead when the zones leave fewer than 64 samples
of block positions per superframe (section 6.4), which is the case at L = 96
in the reduced and formal builds. There the used blocks are too few to shed
the known-symbol share within the superframes that a 64QAM link on a steady
carrier phase can tolerate, so the estimate restarts from zero and learns
with a first time constant of 1,024 updates, which the first growth shift of
10 sets. A front-end offset is then learnt again only over about 1,000
superframes.

5.2 Known symbols and pilots
----------------------------

The known symbols repeat in every superframe, so with a steady carrier phase
their mean does not average out, and an estimate that took in the header
would subtract that mean from every sample. Once dl_frame has locked, the
blocks of the header zones of section 6.3 are therefore left out of the DC
estimate exactly as they are left out of the IQ estimates, and section 5.1
drops the share that the estimate took in before the lock. The
pilots are not left out, so their mean stays in the estimate at their share
among the used symbols. For n pilots of random QPSK values among u used
symbols that share is of the order of sqrt(n)/u of the amplitude. Where the
zones leave most data blocks in use this is sqrt(M)/(L - 64) for M pilots. In
the full build at L = 256 the used symbols are the 32 of one block at the same
place in every superframe, which holds 32/P pilots, so the share is of the
order of sqrt(32/P)/32 (4.4 % at P = 16) and does not shrink with a longer
leak. When the zones would cover every block of a superframe (section 6.4), no
block is left out, and the estimate goes on taking in the known symbols. This
is the case for L below 224 in the full build, where the gear only shortens
the leak for a while. At L = 224 in the full build no block is used after the
first lattice starts (section 6.4), so the estimate holds the value that it had
at the lock.

The gear counts updated blocks, so while the zones hold a fraction f of the
blocks its time grows by 1/(1 - f) in blocks. At two samples per symbol the
zones leave out the following blocks, and the first three gears of a kept
estimate last as given in the table.

.. list-table::
   :header-rows: 1
   :widths: 22 16 30 32

   * - Build
     - L
     - Used blocks
     - First three gears
   * - Reduced
     - 256
     - 41 of every 64
     - 448 updates, 11 superframes
   * - Reduced
     - 128
     - 9 of every 32
     - 448 updates, 50 superframes
   * - Full
     - 256
     - 1 of every 8
     - 56 updates, 56 superframes

At L = 96 in the reduced build the zones leave 1 block of every 24 and the
estimate is cleared at the lock (section 5.1).

For 16QAM and 64QAM software sets ``dc_shift`` to 14 once the link tracks
(Monitor, Start-up Settings). With the header left out, the longer leak no
longer removes a header mean. It lowers the noise of the estimate (its
variance halves with every step of the shift) and slows its response to a
change of the front-end offset, and it leaves the pilot mean unchanged. The 16
fractional bits keep the truncation of the leak below 1/4 of an input LSB at
that shift, where 12 bits would leave up to 4 LSB.

Note that a per-lane estimate would not remove the front-end offset alone. At
exactly two samples per symbol a superframe of L symbols spans 2L samples, and
when 2L is a multiple of LANES every known symbol returns to the same lane in
every superframe. A lane mean then holds the mean of the known symbols that
visit that lane (a few percent of the signal power on a 256-symbol
superframe), and subtracting it distorts every sample of the lane.

6 IQ correction
===============

6.1 Correction
--------------

Every lane and polarization corrects its Q rail with a phase term φ and a gain
term γ, both signed 10-bit with LSB 2^-9. I passes unchanged. With I and Q the
11-bit outputs of the DC stage,

.. code-block:: text

   Q1 = sat11(Q - ((φ·I + 256) >>> 9))
   Q2 = sat11(((512 + γ)·Q1 + 256) >>> 9)

where sat11 clips to -1024..1023. The values of φ and γ for block n are chosen
in stage 3 as shown in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Settings of block n
     - φ, γ
   * - ``iq_en`` = 0
     - 0, 0 (Q2 = Q)
   * - ``iq_en`` = 1, ``iq_override`` = 1
     - ``iq_phase[p]``, ``iq_gain[p]``
   * - ``iq_en`` = 1, ``iq_override`` = 0
     - ``A_p >>> 14``, ``A_g >>> 14`` of the polarization

6.2 Estimation
--------------

An IQ imbalance of the front end arises in the hybrid and in the receiver
tributary of one polarization, so it is common to every lane of that
polarization. Each polarization therefore keeps one pair of signed 24-bit
accumulators, A_g for the gain and A_p for the phase, and applies them to all
of its lanes. The estimates are their top 10 bits (``A >>> 14``). From the
corrected output of block n, stage E1 (beside stage 7) forms per lane

.. code-block:: text

   e_g = I·I - Q2·Q2      (formed as (I + Q2)·(I - Q2))
   e_p = I·Q2

and stages E2 to E4 add them over the lanes of the polarization in three
levels of four-input adds, which gives the block sums E_g and E_p. Stage E5
scales the sums. The scaled sums and the IQ settings of block n then wait in
the delay stages E6 to E18 until the zone flag z(n) of section 6.3 is known,
and the accumulators are updated in step s(n)+24 as in the following table
(sat24 clips to -2^23..2^23-1, r = ``iq_shift`` of block n, c = log2(LANES),
which is 3 in the reduced build and 6 in the full build).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Settings of block n
     - Update
   * - ``iq_en`` = 0 or ``iq_freeze`` = 1 (no override)
     - A_g and A_p hold
   * - ``iq_en`` = 1, ``iq_override`` = 1
     - A_g = ``iq_gain[p]``·2^14, A_p = ``iq_phase[p]``·2^14
   * - ``iq_en`` = 1, ``iq_override`` = 0, ``iq_freeze`` = 0, z(n) = 1
     - A_g and A_p hold
   * - otherwise
     - A_g = sat24(A_g + ((E_g·256) >>> (r+c))), A_p = sat24(A_p + ((E_p·256) >>> (r+c)))

Override takes priority over freeze and over the zone flag. The shift by c
makes the step the lane mean, so the loop gain does not depend on the build.

The loops rest where the samples of the whole block give E[I·I] = E[Q2·Q2] and
E[I·Q2] = 0. With P_I = E[I·I] in DC-stage units (LSB 1/4 of the input LSB),
the time constants are

.. code-block:: text

   tau_g = 2^(r+14) / P_I      blocks      (gain)
   tau_p = 2^(r+15) / P_I      blocks      (phase)

At an input RMS of 32 LSB per rail (P_I = 2^14) and the reset r = 10 this is
1024 blocks for the gain and 2048 blocks for the phase, so the estimates are
within 5 % of their fixed point after about 3100 and 6200 blocks. Each block
contributes LANES samples, so for a noise-like signal at that level the
standard deviation of the estimates is about 6/sqrt(LANES) LSB for the gain and
11/sqrt(LANES) LSB for the phase. Raising r by one doubles the time constants
and halves the variance. The time constants count updated blocks, so while
the zones of section 6.3 hold a fraction f of the blocks they grow by
1/(1 - f) in blocks, and the variance does not change.

The accumulators do not restart at the first lock. They keep the front-end
imbalance learnt before it, and the share of the pseudo-covariance of the
known symbols that they took in before it (on a steady carrier phase) decays
with the time constants above, stretched by the zones. At L = 224 in the full
build the zones leave no block in use (section 6.4), so the accumulators hold
their values from the first lattice on.

Because the update of block n is written in step s(n)+24 and the estimates are
read in stage 3, block n is corrected with the accumulators that contain the
updates of blocks 0 to n-23. The estimates of each polarization (``A_g >>> 14``
and ``A_p >>> 14``) are presented on ``stat.iq_gain_est`` and
``stat.iq_phase_est``.

6.3 Superframe zones
--------------------

A blind estimate cannot tell a front-end imbalance from an unequal I and Q
power of the signal itself. The 64 header symbols repeat in every superframe,
so with a steady carrier phase they hold a pseudo-covariance that does not
average out (a few percent of the power for a 256-symbol superframe, which
moves the estimates by tens of LSB). A carrier frequency offset or laser
phase noise turns it around so that it averages out, but a steady phase is
allowed. Once dl_frame has
locked, the unit therefore leaves out of the IQ estimates every block whose
samples lie near a header, and the blind estimate is formed from the other
blocks. The DC estimate leaves out the same blocks (section 5). Before the
first lock every block is used.

The gearbox reports in every sample step the blocks started by the write of
the previous step (``form.start_seq`` = a, ``form.start_cnt`` = c). With the
fixed latencies of dl_ingress and dl_interp, the samples of block n leave stage
6 in step s(n)+5 and are written by the gearbox in steps s(n)+21 and s(n)+22,
the second for the last samples of block n, which the interpolator window of
the next block still uses. Those writes are reported in steps s(n)+22 and
s(n)+23. A write reported with a and c fills the end of block a-1 and starts
blocks a to a+c-1, so it lies within blocks a-1 to a+1. The zones are judged
on these block numbers, which hold at every ratio of samples per symbol.

The superframe length in blocks is Lb = (64 + ``pilot_groups``·``pilot_period``)
>> log2(SYMBOLS), and the header is HB = 64/SYMBOLS blocks long. A zone covers
the header blocks of a superframe, ZL = ceil(12/SYMBOLS) blocks before them and
ZT = ceil(4/SYMBOLS) blocks after them. The lead margin covers the delay of the
skew stage (up to 15 samples) and the pulse tails, because a sample of stage 6
reaches the gearbox up to 15 samples later than the others of its block. The
trail margin covers the pulse tails. The following table gives the margins
per build.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build
     - HB
     - ZL
     - ZT
   * - Full (SYMBOLS = 32)
     - 2
     - 1
     - 1
   * - Reduced (SYMBOLS = 4)
     - 16
     - 3
     - 1
   * - Formal (SYMBOLS = 2)
     - 32
     - 6
     - 2

6.4 Lattice and zone flag
-------------------------

The unit registers ``stat.sf_valid`` in every cycle. In a cycle in
which ``stat.sf_valid`` is high and its registered value is low (a lock), the
unit takes the anchor A = ``stat.sf_seq``, starts a search with T = A and
drops a start found by an earlier search that has not yet been reached. In each
following cycle the search ends with the start T_on = T when
seq_ge(T, A + HB - 1 + LEAD_K) holds, and otherwise adds Lb to T. The search
uses the Lb of the active settings of that cycle. Because A is at least HB - 1
blocks behind the block that confirmed the lock, T_on is at least LEAD_K blocks
ahead of it, so the gearbox has not started it when the search ends (an
assertion checks this).

In a step in which a start T_on has been found and
seq_in(a, c, T_on) holds, the lattice starts, and the distance used in that
step is d = T_on - a. Otherwise, once a lattice has started, d is the 16-bit
register D, which holds the number of blocks from block a to the next
superframe start. At the end of every step of a started lattice, D takes d - c
when d >= c and d - c + Lb' otherwise. Lb' is the Lb of the settings that the
active copy holds after the step, so a commit that lands at a superframe start
sets the length of the superframe that begins there. A lattice stays in use
until the next lock replaces it or the datapath is reset, so it outlasts a loss
of lock.

With Lb taken from the active settings at the start of the step,
the write reported in step t lies in a zone, k(t) = 1, when a lattice has
started (in this step or before), Lb > ZL + HB + ZT + 2, and either
d <= ZL + 1 or d + HB + ZT >= Lb. The first condition finds blocks a-1 to a+1
within ZL blocks ahead of a superframe start, the second finds them within the
header and the ZT blocks after it. When the zones would cover every block of a
superframe, no block is left out. k is 0 in every step before the first lattice
starts and after a reset. The zone flag of block n is z(n) = k(s(n)+22) or
k(s(n)+23).

The step in which a lattice starts while no lattice has started since reset
has r = 1, and every other step has r = 0. A start that replaces a running
lattice after a later lock leaves r at 0. The leak gear of the DC estimate
starts on r (section 5.1). The clear flag q of a step is 1 when r = 1 and,
with Lb taken from the active settings at the start of the step,

.. code-block:: text

   ZB < Lb < ZB + 64/LANES          (ZB = ZL + HB + ZT + 2)

and 0 otherwise. The zones are then in use but leave fewer than 64 samples of
block positions per superframe. The following table gives the bounds per
build.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Build
     - ZB
     - 64/LANES
     - q = 1 at legal L
   * - Full
     - 6
     - 1
     - none
   * - Reduced
     - 22
     - 8
     - 96
   * - Formal
     - 42
     - 16
     - 96

In the reduced build with a 256-symbol superframe, Lb = 64, k is 1 for 22 of
the 64 values of d, and at two samples per symbol the zones leave out 23 of
every 64 blocks. When Lb = ZB + 1 (L = 224 in the full build) k is 0 for one
value of d only. The two writes of a block are then reported at two values of
d at two samples per symbol, so every block has z(n) = 1 and the DC and IQ
estimates take no update after the first lattice starts.

The pilots are not left out. In the full build two pilots can share a block and
in the reduced build a pilot group spans four blocks at P = 16, so a zone with
the margins above would cover every block. Their pseudo-covariance stays in the
estimate, at the share of the pilots among the used symbols, which is of the
order of sqrt(n)/u of the power for n pilots of random QPSK values among u used
symbols. In the full build at L = 256 the used symbols are one block of 32 with
32/P pilots (section 5.2).

7 Skew correction
=================

7.1 Delay split
---------------

The skew setting is first clipped to -128..+128. A positive value delays Y
relative to X and a negative value delays X relative to Y. With a = \|skew\|,
the lagging polarization (Y when skew >= 0, otherwise X) is delayed by the
integer shift q = a >> 4 (0 to 8 samples) and by the fractional delay f = a & 15
(in 1/16 sample). The leading polarization gets q = 0 and a fixed delay of three
samples, which equals the group delay of the fractional-delay filter at f = 0.

7.2 Integer shift
-----------------

With v the stream of IQ-corrected samples of one polarization, stage 7 forms
u[j] = v[j - q] with the q of that polarization. Eight samples of v are kept
from earlier blocks per polarization. The history spans more than one block
when LANES < 8.

7.3 Fractional delay
--------------------

Stages 8 to 10 form, per rail,

.. code-block:: text

   lagging polarization:  w[j] = sat11((sum over k=0..7 of h_f[k]·u[j-k] + 512) >>> 10)
   leading polarization:  w[j] = u[j - 3]

Seven samples of u are kept from earlier blocks per polarization. Both
polarizations keep their own histories of v and u at all times, so a change of
the lagging polarization only affects the samples whose window spans the change.
For f = 0 the table holds h_0[3] = 1024 and zeros, so w[j] = u[j-3] exactly.

The coefficients are signed 12-bit numbers with 10 fractional bits. The table
is generated from the formula below and rounded with floor(v + 0.5).

.. code-block:: text

   t        = k - 3 - f/16                      (k = 0..7, f = 0..15)
   g_f[k]   = sinc(t) · cos(π·t/8)^2            (sinc(t) = sin(π·t)/(π·t), sinc(0) = 1)
   h_f[k]   = floor(1024 · g_f[k] / (g_f[0] + ... + g_f[7]) + 0.5)

The result w for both polarizations is delayed by the relative amount q + f/16
of the lagging one, plus a common delay of three samples.

8 AGC
=====

8.1 Gain
--------

The AGC gain g is an unsigned 12-bit number with 8 fractional bits (U4.8, 1.0
= 256). It is the top of an unsigned 24-bit accumulator G (g = G >> 12). Stages
11 and 12 scale every rail of both polarizations with the same g

.. code-block:: text

   out = sat10((w·g + 128) >>> 8)

where sat10 clips to -512..511. At unity gain the output equals w, so the output
LSB is a quarter of the input LSB. The gain read in stage 11 is presented with
the block on ``out.agc_gain``, except that a zero block after reset carries 0
(stage 11 loads 0 for a block without its valid bit). The current gain is
presented on ``stat.agc_gain``. G is reset to 2^20 (unity gain).

8.2 Power measurement and loop
------------------------------

The measurement runs from the stage 12 result of block n in stages M1 to M7
beside the output delay. The power P is the mean squared magnitude per complex
sample over both polarizations

.. code-block:: text

   P = (sum over p, l of (I^2 + Q^2)) >> log2(2·LANES)

which is an unsigned number of up to 20 bits. With T = ``agc_target`` and
h = ``agc_shift`` of block n, the error and the update in step s(n)+18 are

.. code-block:: text

   e      = T - P                                (signed)
   G_next = clip(G + ((e·64) >>> h), 0, 2^24 - 1)

The update is made when the active ``agc_run`` of block n is 1 and its
``agc_freeze`` is 0. Otherwise G holds. Block n is scaled with the gain that
contains the updates of blocks 0 to n-9.

Note that the loop gain grows with the signal power. With the delay of nine
blocks the loop is stable for h >= 4 at every target up to 16384 and an input
at full gain up to twice the target. At h = 6 and a target of 9000 it settles
within about 100 blocks.

8.3 Settled flag
----------------

A filtered power P_f (unsigned 20-bit, reset 0) follows P with
P_f = P_f + ((P - P_f) >>> F), updated for every valid block in step s(n)+17,
where F = 3 + log2(64 / LANES) is 3 in the full build and 6 in the reduced
build. The filter therefore spans the same number of symbols in every build.
Header and pilot symbols have the mean data power in every format, so the
superframe structure does not move P_f. In
step s(n)+18 a 5-bit counter counts block n as within tolerance when
\|P_f - T\| <= T >> 3, saturating at 16, and restarts from 0 at a block outside
it. ``stat.agc_settled`` is high while the counter is 16. It is a direct
function of the counter, so when block n brings the counter to 16 the flag is
high from the end of step s(n)+18, and a unit that samples it in its own step
first sees it in step s(n)+19. The filter and the counter run whether or not the
loop is running or frozen.

9 Status outputs
================

The unit drives the status fields listed in the following table. Every field is
a register or a direct function of one.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Meaning
   * - ``stat.agc_gain``
     - Current AGC gain g (U4.8), including the updates of blocks 0 to n after
       step s(n)+18.
   * - ``stat.agc_settled``
     - Power within tolerance for the last 16 blocks.
   * - ``stat.iq_gain_est[p]``
     - γ estimate of polarization p (``A_g >>> 14``), including the updates of
       blocks 0 to n after step s(n)+24.
   * - ``stat.iq_phase_est[p]``
     - φ estimate of polarization p (``A_p >>> 14``), with the same timing.

10 Latency summary
==================

The following table gives the latency of the unit and the delay of each loop.
A loop delay of d blocks means that block n is processed with the estimate that
contains the updates of blocks 0 to n-d.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Path
     - Delay
   * - Input register to ``out``
     - 14 sample steps
   * - DC estimate
     - 24 blocks
   * - IQ estimates
     - 23 blocks
   * - AGC gain
     - 9 blocks

11 Clock gating
===============

Every pipeline stage of the ingress loads only on the step, so the stage
registers are clocked through gates. The gated banks are listed in the
following table.

.. list-table:: Gated banks of dl_ingress
   :header-rows: 1
   :widths: 22 38 40

   * - Module
     - Bank
     - Gate enable
   * - dl_ingress_dc
     - Stages 1, 2 and D3 to D24
     - Step, or ``rst_n`` low
   * - dl_ingress_dc
     - Mean, growth shift and update count
     - Step with a valid block in D24 and z = 0, step with ρ = 1, or
       ``rst_n`` low
   * - dl_ingress_iq
     - Correction and estimation stages
     - Step, or ``rst_n`` low
   * - dl_ingress_iq
     - Correction accumulators
     - Step with a valid block and ``iq_en`` set, or ``rst_n`` low
   * - dl_ingress_skew
     - Skew stages
     - Step, or ``rst_n`` low
   * - dl_ingress_agc
     - Gain, power and loop stages
     - Step, or ``rst_n`` low

Each gate is a dl_clkgate instance, as described for the equalizer (Equalizer, Clock gating). A bank with a reset has its gate enabled while its reset is asserted, so the synchronous reset still reaches it. The input register, the superframe counters and the settings mark run on
``clk``.
