..
   =============================================================================
   output_format.rst : soft-bit output beat format
   =============================================================================

Output Beat Format
------------------

The soft bits leave on an AXI4-Stream port, one beat per transfer, in the
cycles in which ``m_axis_tvalid`` and ``m_axis_tready`` are both high. A beat
holds ``SYMBOLS`` slots of 60 bits. Slot ``j`` occupies bits ``[60*j +: 60]``
of ``m_axis_tdata``. Each slot holds the LLRs of one symbol pair, the X and Y
symbol of one time instant, and the pairs of a superframe fill the slots in
time order from slot 0 of its first beat. Header and pilot symbols are not
sent.

LLR Order in a Slot
~~~~~~~~~~~~~~~~~~~

Every LLR is 5 bits, two's complement, ``-15`` to ``15`` and never 0. A
positive value stands for bit 0. A slot holds the ``2*m`` LLRs of its pair
from its low end, the X symbol first, with ``m`` bits per symbol and
polarization (2 for QPSK, 4 for 16QAM, 6 for 64QAM). The bits ``c[0 .. m-1]``
of a symbol and their Gray labels are given in the Soft Demapping chapter,
LLR Computation section. The following table gives the slot layout.

.. list-table:: Slot layout
   :header-rows: 1

   * - Slot bits
     - QPSK
     - 16QAM
     - 64QAM
   * - ``[5*j +: 5]``, ``j < m``
     - X, ``c[j]``
     - X, ``c[j]``
     - X, ``c[j]``
   * - ``[5*(m+j) +: 5]``, ``j < m``
     - Y, ``c[j]``
     - Y, ``c[j]``
     - Y, ``c[j]``
   * - Unused, 0
     - ``[59:20]``
     - ``[59:40]``
     - none

For QPSK ``c[0]`` is the bit of the I component (1 when I is negative) and
``c[1]`` that of the Q component. For 16QAM ``c[0]`` and ``c[1]`` belong to
I and ``c[2]`` and ``c[3]`` to Q, and for 64QAM ``c[0 .. 2]`` to I and
``c[3 .. 5]`` to Q. The first bit of each rail is its sign. The format can
change between blocks, and every slot is laid out for the format of the
block that its pair came from.

Sideband
~~~~~~~~

The sideband signals of a beat are listed in the following table.

.. list-table:: Beat sideband
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``m_axis_tkeep[j]``
     - Slot ``j`` holds a pair. All ones except in a beat with
       ``m_axis_tlast``, where the held pairs fill slots ``0 .. h-1`` and
       ``h`` may be any value from 0 to ``SYMBOLS``. Empty slots are 0
   * - ``m_axis_tlast``
     - Last beat of a superframe, normal or aborted
   * - ``m_axis_tuser[0]``
     - First beat of a superframe
   * - ``m_axis_tuser[1]``
     - Discontinuity: data was lost before this beat (a reset, a stop or a
       dropped beat). Set on the first beat of the first superframe after it,
       and on the closing beat that follows a dropped beat. It may be set on
       the closing beat that a datapath reset writes
   * - ``m_axis_tuser[2]``
     - Abort: the superframe is incomplete. Only with ``m_axis_tlast``
   * - ``m_axis_tuser[3]``
     - Reserved, 0

Superframe Framing
~~~~~~~~~~~~~~~~~~

Every superframe that starts on the port ends on it. It starts with a beat
that has ``tuser[0]`` set and ends with a beat that has ``m_axis_tlast`` set,
possibly the same beat. No beat comes between its end and the next start. A
complete superframe of ``M`` groups of ``P`` symbols carries ``M*(P-1)``
pairs, in ``ceil(M*(P-1)/SYMBOLS)`` beats. An aborted superframe ends with a
beat that has ``tlast`` and ``tuser[2]`` set, and its pairs before the abort
are valid LLRs.

Output begins only at a superframe start after the receiver has settled,
after reset and after every restart or loss of alignment. The receiver must
be tracking, the quarter turn of both polarizations must be anchored on a
header that carrier recovery decided after the frequency had settled, and
for 16QAM and 64QAM the release dwell (ACQ_TIME[6] DWELL) must have passed
since tracking was entered. The rules are given in the Monitor chapter,
Controls section, and the Superframe Handling chapter, Release section.

Handshake
~~~~~~~~~

``m_axis_tvalid`` never falls and the beat never changes until it is accepted,
including through a datapath reset. While ``rst_n`` is low ``m_axis_tvalid``
is 0. The FIFO holds 16 beats besides the one on the port. When it runs short
of room, beats are dropped, counted in the FIFO overflow counter, and the
framing rules above still hold.
