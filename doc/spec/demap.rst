..
   =============================================================================
   demap.rst : dl_demap soft demapper, packer and output port
   =============================================================================

Soft Demapping and Output (dl_demap)
====================================

dl_demap turns the framed blocks of dl_frame into LLRs, removes the header and
pilot symbols, packs the remaining symbol pairs into beats of ``S`` slots and
writes the beats into a 16-entry output FIFO that feeds the AXI4-Stream port.
The demapper and the packer are in the symbol domain and step with ``in.step``.
They are reset by the datapath reset ``dp_rst_n``. The FIFO, its writer and the
port run every cycle and are reset by ``rst_n`` only. The beat format is given
in the Interface chapter, Output Beat Format section.

Ports
-----

The unit has the following ports.

.. list-table:: Ports of dl_demap
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``rst_n``
     - in
     - Full reset, for the FIFO, its writer and the port
   * - ``dp_rst_n``
     - in
     - Datapath reset, for the demapper and the packer
   * - ``in``
     - ``dl_frm_if.dst``
     - Framed blocks from dl_frame
   * - ``cfg_if``
     - ``dl_cfg_if.unit``
     - ``fmt`` of the committed configuration and its target block
   * - ``ctl``
     - ``dl_ctl_if.sym``
     - ``track`` and ``nv``
   * - ``stat``
     - ``dl_stat_if.demap``
     - ``fifo_drop``, ``demap_step``, ``demap_seq``
   * - ``m_axis_*``
     - out, ``tready`` in
     - AXI4-Stream output

LLR Computation
---------------

The format of a block selects the grid of its symbols (Carrier Recovery,
section 1.4, with ``L`` levels of step ``G`` per rail) and ``m``, the number of
bits per symbol and polarization (2 for QPSK, 4 for 16QAM, 6 for 64QAM). The
value 3 of ``fmt`` is taken as QPSK. dl_demap keeps its own active
configuration. It is loaded from ``cfg_if.cfg`` while ``dp_rst_n`` is low and
replaced at the end of the step in which live block ``cfg_if.target`` is on
``in`` while ``cfg_if.pend`` is set, so a new format applies from the target
block on.

Every rail value ``x`` (``r.re`` or ``r.im`` of a symbol, 10-bit signed)
carries ``m/2`` bits ``b0``, ``b1`` and ``b2``. The hard decision on ``x`` is
the level index ``i`` on the full-scale grid of Carrier Recovery, section
1.4, by its constant thresholds, and the bits of the rail are the Gray label
``g = (i ^ (i >> 1)) ^ (L/2)``, with ``b0`` its top bit and the last bit its
lowest. ``b0`` is therefore the sign (1 for a negative level). The following
table gives the labels.

.. list-table:: Rail labels ``b0 b1 b2`` per level
   :header-rows: 1

   * - Format
     - Levels from the most negative
     - Labels
   * - QPSK
     - -128, 128
     - 1, 0
   * - 16QAM
     - -172, -57, 57, 172
     - 10, 11, 01, 00
   * - 64QAM
     - -196, -140, -84, -28, 28, 84, 140, 196
     - 100, 101, 111, 110, 010, 011, 001, 000

The bits of one symbol are numbered ``c[0] .. c[m-1]``. The I rail carries
``c[0 .. m/2-1]`` and the Q rail ``c[m/2 .. m-1]``, each in the order ``b0``,
``b1``, ``b2``.

Each bit gets the max-log LLR ``(D1 - D0)/nv``, where ``D1`` and ``D0`` are
the squared distances from ``x`` to the nearest level whose label has the bit
at 1 and at 0. On the ideal grid with step ``G`` (Carrier Recovery, section
1.4) and ``a = abs(x)`` (0 to 512) this is ``4*G*t/nv``, where ``t`` is
piecewise linear in ``a`` with its breaks at the even multiples of ``G``.
The hardware places the breaks at the positive full-scale thresholds of
section 1.4, 115 for 16QAM and 56, 112 and 168 for 64QAM, and forms ``t`` as
given in the following table. Every piece meets its neighbour at the break,
and ``t`` is 0 where ``a`` is a threshold at which the bit changes.

.. list-table:: LLR magnitude ``t`` per bit
   :header-rows: 1

   * - Format
     - Bit
     - ``t``
   * - QPSK
     - ``b0``
     - ``a``
   * - 16QAM
     - ``b0``
     - ``a`` for ``a < 115``, else ``2*a - 115``
   * - 16QAM
     - ``b1``
     - ``abs(a - 115)``
   * - 64QAM
     - ``b0``
     - ``a``, ``2*a - 56``, ``3*a - 168``, ``4*a - 336`` for ``a`` in
       ``[0, 56)``, ``[56, 112)``, ``[112, 168)``, ``[168, 512]``
   * - 64QAM
     - ``b1``
     - ``168 - 2*a`` for ``a < 56``, ``abs(a - 112)`` for ``56 <= a < 168``,
       ``2*a - 280`` for ``a >= 168``
   * - 64QAM
     - ``b2``
     - ``abs(abs(a - 112) - 56)``

``t`` is at most 1712. The factor ``4*G`` is not a power of two for 16QAM and
64QAM, so it is folded into the reciprocal of the noise variance, which is
formed once per block. ``nv`` is ``ctl.nv``, the noise power per complex
symbol in LSB² of ``r`` (16-bit unsigned), sampled with each block as it
enters the unit. A value of 0 is taken as 1. With ``e`` the position of the
leading one of ``nv`` (``0 .. 15``) and ``f`` the six bits below it
(``f = floor(nv * 2^(15-e) / 2^9) mod 64``, zero-filled when ``e < 6``),
the scaled reciprocal table of format ``k`` holds

``RS_k(f) = floor(N_k / (64 + f) + 1/2)``, for ``f = 0 .. 63``,

with the numerator ``N_k = round(512*G)*2^(s_k - 2)`` and the shift ``s_k``
of the following table. Every entry is a 9-bit value. For QPSK the table is
the reciprocal table of the first release, ``floor(2^14 / (64 + f) + 1/2)``.

.. list-table:: LLR scale per format
   :header-rows: 1

   * - Format
     - ``round(512*G)``
     - ``s_k``
     - ``N_k``
     - ``RS_k(0)`` .. ``RS_k(63)``
   * - QPSK
     - 65536
     - 0
     - 16384
     - 256 .. 129
   * - 16QAM
     - 29309
     - 2
     - 29309
     - 458 .. 231
   * - 64QAM
     - 14301
     - 3
     - 28602
     - 447 .. 225

With ``E = e + s_k`` the LLR, ``2*t*RS_k(f)/2^E``, close to ``4*G*t/nv``, is
formed as follows.

1. ``p = t * RS_k(f)``, 20 bits.
2. ``u = 2*p`` when ``E = 0``, ``p`` when ``E = 1``, and
   ``floor((p + 2^(E-2)) / 2^(E-1))`` when ``E >= 2``.
3. ``mag = min(15, max(1, u))``.
4. ``LLR = -mag`` when the bit of the decided label is 1, else ``+mag``, as a
   5-bit two's complement value.

The LLR therefore lies in ``-15 .. -1`` or ``1 .. 15``, and its sign always
agrees with the hard decision. Away from a decision threshold this is the sign
of ``D1 - D0``. Next to a threshold ``t`` is 0 or 1, and the LLR is +1 or
-1 by the label bit of the decided level index. The negative thresholds of
16QAM (-114 against 115) are one nearer zero than the positive one, so at
``x = -114`` the decision is the inner level and ``t`` of ``b1`` is 1.

Pilot Removal and Packing
-------------------------

A pair is the X and Y symbol at the same lane of a block. A pair is data when
the mark of its X symbol, ``in.ksb[0][l].mark``, is MARK_DATA. After the
alignment in dl_frame both marks are equal. The data pairs of a block are
compacted in lane order, and each becomes one slot. The LLR of bit ``c[j]``
of the X symbol is placed at slot bits ``[5*j +: 5]`` and that of the Y symbol
at ``[5*(m+j) +: 5]``. The slot bits above ``10*m`` are 0. Every slot is laid
out for the format of its own block, so a beat that spans a format change
holds slots of both formats.

A block is usable when ``in.sb.live`` and ``in.valid`` are set, ``in.abort``
is clear and ``ctl.track`` was 1 when it entered. dl_frame sets ``in.valid``
only on released blocks (Superframe Handling, Release), and ``ctl.track`` is
the output release of dl_mon, which for 16QAM and 64QAM follows the entry
into ACQ_TRACK by the release dwell (Monitor, Controls). The packer is idle or has an open superframe. The following table
gives its action for block ``n``. ``next`` is block ``n + 1``, which the packer
sees one stage ahead, so the last block of a superframe is known when it is
packed.

.. list-table:: Packer actions for block n
   :header-rows: 1

   * - Condition
     - Action
   * - Idle, ``n`` usable with ``in.sf_start``
     - Open a superframe with this block. Its first beat carries the start
       flag, and the discontinuity flag when it is pending
   * - Idle, otherwise
     - Nothing
   * - Open, ``n`` not usable
     - Close with abort: no pairs of ``n`` are taken, the held pairs go out in
       a beat with ``tlast`` and the abort flag, the discontinuity flag becomes
       pending, the packer goes idle
   * - Open, ``n`` usable
     - Take the data pairs of ``n``. When ``next`` is usable with
       ``in.sf_start``, close: the held pairs go out with ``tlast`` and the
       packer goes idle

The packer holds up to ``S - 1`` pairs between blocks. Taken pairs are appended
in order, and whenever more than ``S`` pairs are held, or exactly ``S`` without
a close, the first ``S`` go out as a full beat (``tkeep`` all ones). A close
then sends all remaining held pairs, ``h`` of them with ``0 <= h <= S``, in
slots ``0 .. h-1`` of a beat with ``tlast`` and ``tkeep[j] = 1`` for ``j < h``.
A block that fills a beat and also closes sends two beats. The discontinuity flag is pending after a datapath reset and after every close
with abort, and is cleared by the first beat of the next superframe. A
superframe opened and aborted before any full beat gives one beat with the
start flag, ``tlast`` and the abort flag.

Output FIFO
-----------

The FIFO holds 16 beats in a RAM (``dl_ram_1r1w``). The beat shown on the port
sits in the registered read port and is not counted. ``count`` is the number of
beats in the RAM. One entry is reserved for a beat that closes a superframe: a
beat without ``tlast`` is written only when ``count < 15``, a beat with
``tlast`` when ``count < 16``. The writer keeps whether a superframe is open in
the FIFO, which is the case when the last beat written had no ``tlast``. The
following table gives what happens to a beat from the packer.

.. list-table:: FIFO writer actions
   :header-rows: 1

   * - Beat and state
     - Action
   * - Start flag, room
     - Write, the superframe is open unless the beat has ``tlast``
   * - Start flag, no room
     - Drop and pulse ``fifo_drop``. Discard the rest of the superframe and
       make the discontinuity flag pending
   * - No start flag, superframe not open in the FIFO
     - Discard, because the superframe lost a beat earlier
   * - No start flag, open, room
     - Write, a beat with ``tlast`` closes the superframe
   * - No start flag, open, no room
     - Drop and pulse ``fifo_drop``. Write instead a beat with ``tlast``, the
       abort flag and ``tkeep = 0`` into the reserved entry, discard the rest
       of the superframe, make the discontinuity flag pending

While the writer's discontinuity flag is pending, every beat written carries
the discontinuity flag, and a written beat with the start flag clears it. So
after a drop in mid-superframe both the closing beat and the first beat of the
next written superframe carry it. The packer's beats come at most one per
cycle. The first beat of a block is offered in the cycle of the step in which
the block reaches the output stage, a second one in the next cycle.

The read side reads the oldest beat in every cycle in which ``count > 0`` and
the port is empty or its beat is accepted, and the beat is on the port from the
next cycle. A beat written in cycle ``c`` is counted from cycle ``c + 1``, so it
reaches an empty port in cycle ``c + 2``. A beat on the port is held until
accepted.

Stops and Resets
----------------

The following table gives what the unit does at each stop.

.. list-table:: Stops
   :header-rows: 1

   * - Event
     - Response
   * - ``ctl.track`` falls
     - The first block that entered with ``ctl.track`` low closes the open
       superframe with abort. Beats in the FIFO and on the port drain
       normally
   * - ``in.abort`` (dl_frame lost alignment)
     - The block is not usable, and the open superframe closes with abort
   * - ``dp_rst_n`` low
     - The demapper and packer are reset and their beats in flight are lost.
       When a superframe is open in the FIFO, the writer writes a beat with
       ``tlast``, the abort flag and ``tkeep = 0`` in the first cycle of the
       reset. The FIFO and the port keep their beats and drain normally
   * - ``rst_n`` low
     - FIFO empty, ``m_axis_tvalid`` is 0 in every cycle in which ``rst_n``
       is low

After a stop, output resumes at the first usable block with ``in.sf_start``,
and the first beat of that superframe carries the discontinuity flag.

Latency and Status
------------------

The latency is ``LAT_DEMAP = 12`` steps: the beat that the pairs of the block
shown on ``in`` in step ``n`` complete is offered to the FIFO writer in the
cycle of step ``n + 12``. A pair can wait in the packer for later blocks until
its beat is full. The following table lists the status outputs.

.. list-table:: Status of dl_demap
   :header-rows: 1

   * - Field
     - Meaning
   * - ``fifo_drop``
     - Pulse in the cycle a beat is dropped for lack of room
   * - ``demap_step``
     - ``in.step`` for a live block (``in.sb.live``)
   * - ``demap_seq``
     - ``in.sb.seq``, the block at the input stage

Clock Gating
------------

The data registers of the LLR and packing pipeline hold between steps, so
their clocks are gated. The gated banks are listed in the following table.

.. list-table:: Gated banks of dl_demap
   :header-rows: 1
   :widths: 22 38 40

   * - Module
     - Bank
     - Gate enable
   * - dl_demap
     - Input symbols, noise variance, data flags and gap lines
     - ``in.step``
   * - dl_demap_llr
     - LLR stages 2 to 7
     - Step
   * - dl_demap_pack
     - Compaction, rotation and beat registers
     - Step

The registers with a reset (block flags, counts, the held pairs and the
second beat) and the output FIFO run on ``clk``.
