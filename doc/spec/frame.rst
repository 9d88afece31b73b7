..
   =============================================================================
   frame.rst : dl_frame superframe search, lock and alignment
   =============================================================================

Superframe Handling (dl_frame)
==============================

dl_frame finds the superframe header on the output of dl_foe, locks to it,
asks the gearbox once to move the header to lane 0, and publishes the mapping
of header sequences and superframe positions that dl_foe uses to attach known
symbols. On the output of dl_cpr it resolves the quarter-turn ambiguity of each
polarization, corrects cycle slips at the pilots, swaps the outputs when output
0 carries the Y header, aligns X and Y to within a symbol, and marks each block
for dl_demap and dl_mon.

``S`` stands for ``SYMBOLS`` below. Every block register of the unit steps with
the step of the interface that feeds it (``search.step`` for the search and the
lock controller, ``in.step`` for the output path). Both are copies of the
symbol-domain step. Block sequence arithmetic is modulo 2^16 and comparisons
use ``seq_ge``.

A block whose ``sb.live`` is 0 (a void block after a reset) is never evaluated
by the lock controller, casts no rotation votes and is never valid on ``out``.
The output ``sb`` and ``ksb`` are all zeros until the output path has filled
after a reset, which takes ``LAT_FRAME`` steps.

dl_frame shares the datapath reset with dl_cpr, whose stages clear ``sb`` on
reset (Carrier Recovery, section 3.8). The first ``LAT_CPR`` blocks that reach
dl_frame after either reset are therefore void, and the output path may take
them as void without looking at their contents.

Superframe
----------

A superframe has a 64-symbol known header per polarization followed by ``M``
pilot groups of ``P`` symbols (``M = pilot_groups``, ``P = pilot_period``).
Each group starts with one pilot. The length is ``L = 64 + M*P`` symbols. The
following table gives the symbol at superframe position ``j``.

.. list-table:: Superframe positions
   :header-rows: 1

   * - Position
     - Symbol
   * - ``0 <= j < 64``
     - Header symbol ``j``
   * - ``j >= 64`` and ``(j-64) mod P = 0``
     - Pilot ``(j-64)/P``
   * - Other
     - Data

The configuration must satisfy the following rules. The unit does not check
them, and its behavior is undefined otherwise.

* ``16 <= P <= 128`` and ``M >= 1``
* ``L`` is a multiple of 32, so every aligned superframe starts at a block
  boundary in every build
* ``L <= 8192`` (the range of ``map.pos``)

``Lb = L/S`` is the superframe length in blocks and ``HB = 64/S`` the header
length in blocks.

Known symbols are 2-bit codes ``q``. Bit 0 set means a negative I component
and bit 1 set a negative Q component. Header and pilot symbols are QPSK points
on the reference ring in every format, ``(+-128, +-128)`` at the reference
power of Carrier Recovery, section 1.4, so every rule of this section that
looks at a known symbol is the same for QPSK, 16QAM and 64QAM. The header sequences are read from bank
``pilot.foe_bank`` of the pilot memory, X header symbol ``i`` at bits
``[2*i +: 2]`` and Y header symbol ``i`` at bits ``[128 + 2*i +: 2]``.

Build Constants
---------------

The unit uses the following constants. ``LEAD_K``, ``LAT_FOE``, ``LAT_CPR``
and ``SEG_BLOCKS`` come from ``dl_pkg``.

.. list-table:: Constants of dl_frame
   :header-rows: 1

   * - Name
     - Value
     - Full
     - Reduced
     - Formal
   * - ``S``
     - ``SYMBOLS``
     - 32
     - 4
     - 2
   * - ``HB``
     - ``64/S``
     - 2
     - 16
     - 32
   * - ``DS`` (search depth)
     - 5
     - 5
     - 5
     - 5
   * - ``WAIT``
     - ``ceil(16/S)``
     - 1
     - 4
     - 8
   * - ``SHIFT_LEAD``
     - ``LEAD_K + DS + 1``
     - 90
     - 124
     - 164
   * - ``MAP_LEAD``
     - ``DS + LAT_FOE + 8``
     - 17
     - 17
     - 17
   * - ``SEG_BLOCKS``
     - ``128/S``
     - 4
     - 32
     - 64
   * - ``LAT_FRAME``
     - ``10 + SEG_BLOCKS``
     - 14
     - 42
     - 74

Ports
-----

The unit connects to the following interfaces.

.. list-table:: Ports of dl_frame
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - ``search``
     - ``dl_ksym_if.dst``
     - dl_foe output, before carrier phase recovery, for the header search
   * - ``in``
     - ``dl_cpr_if.dst``
     - dl_cpr output: ``r``, ``dec``, ``ksb``, ``sb`` and ``jump`` (``theta``
       is not used)
   * - ``out``
     - ``dl_frm_if.src``
     - Framed, rotated, swapped and aligned blocks to dl_demap and dl_mon
   * - ``map``
     - ``dl_map_if.frame``
     - Published header sequence and position per output
   * - ``pilot``
     - ``dl_pilot_if.frame``
     - Header sequences
   * - ``shift``
     - ``dl_shift_if.requester``
     - One-symbol shift requests to the gearbox
   * - ``cfg_if``
     - ``dl_cfg_if.unit``
     - ``pilot_period``, ``pilot_groups``, ``miss_limit``, ``hdr_thresh``
   * - ``ctl``
     - ``dl_ctl_if.sym``
     - ``frame_run``
   * - ``stat``
     - ``dl_stat_if.frame``
     - Lock status and events
   * - ``sfs``
     - ``dl_sfs_if.frame``
     - Superframe start per output to dl_cpr and dl_err (Format Changes at
       the Superframe Start section)

Header Search
-------------

The search works on ``search.data``, output ``o`` of 0 and 1, lane 0 being
the earliest symbol of a block. Block ``n`` is the block shown on ``search`` in
step ``n``, and ``a = n*S + l`` is the running position of lane ``l``.

Each component of a symbol ``y`` is truncated to its top six bits,
``u = floor(y / 16)`` (6-bit signed). The differential of position ``a`` is
the product with the previous symbol of the same output, turned by 45 degrees
and sliced by sign:

* ``pr = u(a).re*u(a-1).re + u(a).im*u(a-1).im``
* ``pi = u(a).im*u(a-1).re - u(a).re*u(a-1).im``
* ``g(a) = {pr + pi < 0, pr - pi < 0}``

All products and sums are exact. For QPSK points the product lies near a
multiple of a quarter turn, ``d`` quarter turns, and ``g`` is then
``gray(d) = {d[1], d[1] xor d[0]}``. A carrier phase cancels in the product,
and a frequency offset turns it by less than the 45-degree margin as long as
it stays below an eighth of a turn per symbol. For the first block after a
reset, the symbol before lane 0 is taken as 0, which gives ``g = 0``.

The known differentials of header sequence ``h`` (0 for X, 1 for Y) are
``k_h(j) = gray((idx(H_h(j)) - idx(H_h(j-1))) mod 4)`` for ``j = 1 .. 63``,
where the quadrant index of a known code ``c`` is
``idx(c) = 2*c[1] + (c[1] xor c[0])``, the count of quarter turns from the
first quadrant.

The metric of a header of sequence ``h`` on output ``o`` that ends at position
``e`` (header symbol 63 at ``e``) counts the agreeing bits over the 63
differentials:

``metric(o, h, e) = sum over j = 1..63 and b = 0..1 of [g(e-63+j)[b] = k_h(j)[b]]``

The metric runs from 0 to 126. A clean header gives 126 and random data 63 on
average with a standard deviation near 7, so ``hdr_thresh`` must be set well
above 63. The working range is 100 to 112. The detection flag is
``det(o, h, e) = metric >= hdr_thresh``. Each step evaluates the ``S`` end positions of one block for each output and each
sequence, ``4*S`` correlators, each a pair of popcount trees (one per
differential bit).

The metrics of block ``n`` are evaluated by the lock controller in step
``n + DS``. The differentials that reach back into earlier blocks come from a
history of 62 differentials per output. After a reset that history holds
differentials of code 0. The header sequences are read from the
pilot memory in every cycle. The search configuration (``hdr_thresh``,
``pilot_period``, ``pilot_groups``, ``miss_limit``) is applied by the lock
controller when it evaluates block ``cfg_if.target``, and that block is
evaluated with the committed values. A committed change of ``L`` therefore
sends the controller to SEARCH at the target block itself, which is invalid
and carries ``out.abort`` when the block before it was valid. No header is
counted as missed there and ``frame_loss`` does not pulse. dl_mon bounds the
search that follows by its lock lapse (Monitor, Acquisition State Machine).

Within one block, the first detection of output ``o`` is the lowest lane with
``det(o,0,e) or det(o,1,e)``. Sequence X wins when both detect at that lane.

Lock Controller
---------------

The lock controller evaluates one block per step. Its states are listed in the
following table.

.. list-table:: Lock controller states
   :header-rows: 1

   * - State
     - Meaning
   * - SEARCH
     - No candidate
   * - VERIFY
     - A candidate header of output 0 waits for its repeat ``Lb`` blocks later
   * - PAIR
     - The header of output 1 is looked up within 16 symbols of that of
       output 0
   * - SHIFT
     - Shift requests to the gearbox move the later header to lane 0
   * - CONFIRM
     - The header is awaited at lane 0
   * - TRACK
     - Locked and aligned, the header is checked once per superframe

The following events move the controller, in priority order, for block ``B``
evaluated in a step:

1. ``ctl.frame_run`` is low, or the superframe length ``L`` of the active
   configuration changed since the last evaluated block. The state goes to
   SEARCH.
2. ``B`` carries ``sb.slip``. In TRACK the state goes to SHIFT with the
   realigning request count given in the Slips section. In VERIFY, PAIR, SHIFT
   and CONFIRM the state goes to SEARCH.
3. The rules of the current state below.

In SEARCH, a first detection of output 0 at lane ``l0`` with sequence ``s0``
in block ``B`` makes it the candidate. The state goes to VERIFY and expects the
repeat in block ``B + Lb``.

In VERIFY, the expected block is checked at ``det(0, s0, l0)`` only. If it is
set, the state goes to PAIR and the candidate block becomes ``B0``. Otherwise a
first detection of output 0 in the expected block becomes a new candidate, and
without one the state goes to SEARCH. Blocks before the expected one are not
looked at.

In PAIR, block ``B0 + WAIT + 1`` is evaluated against the detections of
output 1 with sequence ``1 - s0``, kept as a history of one flag per position.
With ``e0 = B0*S + l0``, the offset ``k`` is the smallest value in
``-16 .. 16`` with ``det(1, 1-s0, e0 + k)`` set. Without one the state goes to
SEARCH. With one, the controller sets the following values and goes to SHIFT.

.. list-table:: Values set when the pair is found
   :header-rows: 1

   * - Value
     - Setting
   * - ``swap``
     - ``s0`` (output 0 carries the Y header)
   * - ``offset``
     - ``k``, the header of output 1 minus that of output 0, in symbols
   * - ``ref`` (later output)
     - 1 when ``k > 0``, else 0
   * - ``ref_sel``
     - ``1 - s0`` when ``ref = 1``, else ``s0``
   * - ``d`` (delay of the earlier output)
     - ``abs(k)``
   * - Start lane ``s``
     - ``(l0 + max(k,0) + 1) mod S``, lane of header symbol 0 of ``ref``
   * - Requests ``n_req``, direction
     - ``s`` drops when ``s <= S/2``, else ``S - s`` repeats

In SHIFT, the requester issues the ``n_req`` one-symbol requests one after
another, and holds ``shift.req``, ``shift.target`` and ``shift.dir``
(SHIFT_DROP or SHIFT_REPEAT) until ``shift.done`` or ``shift.reject``. The
first request is set in the cycle of the step that enters SHIFT, so
``shift.req`` is high from the next cycle. After a ``done`` in cycle ``c``,
``req`` is low in cycle ``c + 1`` and the next request is set in that cycle,
high from cycle ``c + 2``. The target is ``B + SHIFT_LEAD``, where ``B`` is the
block evaluated most recently up to and including the cycle in which the
request is set. Each request therefore takes about ``SHIFT_LEAD`` blocks less
the depth from the gearbox to the search, so an alignment of ``S/2`` symbols
is the slowest case of the lock. After a ``reject`` no further request is
raised, and the state goes to SEARCH at the next evaluated block. The state
goes to CONFIRM at the first evaluated block ``B`` with no request left or
held and ``seq_ge(B, T)``, where ``T`` is the target of the last executed
request, or the block at which SHIFT was entered when ``n_req = 0``. When the
state leaves SHIFT with a request still held, that request is held to its
``done`` or ``reject`` and then ignored.

In CONFIRM, each evaluated block is checked at ``det(ref, ref_sel, B*S+S-1)``,
a header of the later output ending at the last lane. When it is set, the
state goes to TRACK. Block ``B`` then has superframe block index ``HB - 1``,
``hdr_seen`` pulses, and the mapping is published. Without a confirmation
within ``2*Lb`` evaluated blocks the state goes to SEARCH.

In TRACK, the superframe block index ``x`` advances by one per block modulo
``Lb``. At ``x = HB - 1`` the header is checked at
``det(ref, ref_sel, B*S+S-1)``. A hit pulses ``hdr_seen`` and clears the miss
count. A miss pulses ``hdr_miss`` and counts. When the count reaches
``max(1, miss_limit)``, ``frame_loss`` pulses and the state goes to SEARCH.

The swap and the X/Y offset found by PAIR are kept through a slip
realignment, because a slip drops the same symbols on both polarizations.

Published Mapping
-----------------

On entering TRACK at block ``B`` the controller publishes the mapping and
holds it. ``map.valid`` is set while the state is TRACK. The published values
are listed in the following table.

.. list-table:: Mapping on map
   :header-rows: 1

   * - Field
     - Value
   * - ``map.target``
     - ``B + MAP_LEAD``
   * - ``map.hdr_sel[0]``
     - ``s0``
   * - ``map.hdr_sel[1]``
     - ``1 - s0``
   * - ``map.pos[ref]``
     - ``S * ((HB - 1 + MAP_LEAD) mod Lb)``
   * - ``map.pos[1-ref]``
     - ``(map.pos[ref] + d) mod L``

The earlier output started its superframe ``d`` symbols before the later one,
so its position is ``d`` greater. dl_foe takes the mapping when block
``map.target`` reaches its input, which is at least four steps after the
mapping is set.

Output Path
-----------

The output path is a pipeline of ``LAT_FRAME`` steps. Block ``n`` presented on
``in`` in step ``n`` is presented on ``out`` in step ``n + LAT_FRAME``, and the
output registers hold between steps. The following table lists the stages,
stage ``k`` holding block ``n`` in step ``n + k``.

.. list-table:: Output path stages
   :header-rows: 1

   * - Stage
     - Function
   * - 1
     - Input register, rotation votes, pilot decisions
   * - 2 to ``SEG_BLOCKS + 2``
     - Segment buffer and correction tags, a delay of ``SEG_BLOCKS + 1`` steps
   * - ``SEG_BLOCKS + 3``
     - X/Y alignment of symbols and tags
   * - ``SEG_BLOCKS + 4``
     - Quarter-turn rotation, swap and release
   * - ``SEG_BLOCKS + 5`` to ``SEG_BLOCKS + 10``
     - Delay, the last stage is ``out``

The segment buffer holds the symbols while the pilots that follow them are
decided, so that a cycle-slip correction can reach back up to 127 symbols
before its pilot.

The segment buffer and the output delay are fixed delay lines. Each step
writes one block record (both outputs and the sideband) and reads the record
written a fixed number of steps earlier. The implementation depends on the
length, as the following table shows.

.. list-table:: Delay lines by build
   :header-rows: 1

   * - Delay line
     - Length (steps)
     - Full build
     - Reduced build
     - Formal build
   * - Segment buffer
     - ``SEG_BLOCKS + 1``
     - 5, register chain
     - 33, RAM
     - 65, RAM
   * - Output delay
     - 6
     - register chain
     - register chain
     - register chain
   * - Correction tags
     - ``SEG_BLOCKS + 1``
     - register chain
     - register chain
     - register chain

A delay line of up to eight steps is a chain of step-enabled registers and is
not a memory. A longer line is a circular buffer of ``length - 1`` rows with a
registered read, placed in the one-read one-write RAM wrapper and split by
width into slices of at most 4096 bits. In the full build the two chains hold
11 records of 2050 bits, and the reduced segment buffer is three slices of
124 bits by 32 rows. Neither kind is reset. The correction tags (2 bits per
symbol and output) run beside the segment buffer in a reset register chain,
because every stage of it is updated when a slip is found.

Block Flags
~~~~~~~~~~~

The lock controller computes the flags of each block it evaluates and they
travel with the block to the rotator, where the release rule (Release
section) forms ``out.valid``, ``out.sf_start`` and ``out.abort`` from them.
For block ``B`` the following values are set, with ``x`` the superframe block
index of ``B`` and ``T`` the published ``map.target``.

* ``aligned`` is set in TRACK at the first block with ``x = 0`` and
  ``seq_ge(B, T + WAIT)``, and cleared whenever the state leaves TRACK.
* ``valid`` is 1 when the state after evaluating ``B`` is TRACK and
  ``aligned`` is set after it.
* ``sf_start`` is ``valid`` and ``x = 0``.
* ``abort`` is 1 when the previous evaluated block was valid and ``B`` is
  not.

A block that carries ``sb.slip``, the block at which the miss limit is reached
and a block evaluated with ``ctl.frame_run`` low are therefore invalid, and the
first of them after valid blocks carries ``abort``. ``out.r``, ``out.dec``
and ``out.ksb`` have no meaning while ``out.valid`` is low. ``out.sb`` is the
sideband of the later output's block.

The ``WAIT`` blocks of margin let dl_foe mark the whole header of the earlier
output before the first valid superframe.

Rotation Votes
~~~~~~~~~~~~~~

Each output resolves its own quarter-turn ambiguity from its header symbols, the
symbols with ``ksb.mark = MARK_HEADER``. For such a symbol the vote is
``v = (idx(c(r)) - idx(known)) mod 4``, with ``c(r) = {r.im < 0, r.re < 0}``
the quadrant code of the received ``r``. A header run of an output is a
sequence of header-marked symbols. Four counts per output (7 bits, saturating)
restart with the first block of a run and add the votes of each block of the
run. The run ends in the block whose last lane is not marked, or at the first
block without header marks when the run reached the last lane. Two runs never
share a block, because headers are at least 32 symbols apart.

When a run ends, the ``v`` with the largest count, the lowest ``v`` on a tie,
becomes the rotation candidate of the output if its count is at least 32.
Otherwise the candidate keeps its value, so a header destroyed by noise leaves
the rotation alone. The reset value of the candidate is 0. The votes of block
``m`` are counted in the step in which it is in stage 3 (step ``m + 3``), and a
candidate formed there is visible from step ``m + 4``.

Each candidate carries a settled flag, which tells whether dl_cpr decided its
header after the frequency of dl_foe had settled. A block is settled when it
has ``sb.live`` and ``sb.fo_final`` set. In a step in which a run forms a
candidate, the flag is set when every block of the run and the block in stage
3 are settled, and cleared otherwise. In every other step it is cleared when
the block in stage 3 is not settled, and kept otherwise. A run that ends
without a count of 32 keeps the flag with the candidate. The flag is formed
in the same step as the candidate and is 0 after reset.

The rotator takes the candidate as its anchor when a block with ``sf_start``
passes from stage ``SEG_BLOCKS + 3`` to ``SEG_BLOCKS + 4`` and the block
before it was not released (``out.valid`` low). This is the first superframe
start after every lock, and every later one until a release. For block ``n``
this is step ``n + SEG_BLOCKS + 3``. For
every allowed ``L`` in every build the candidate is the majority of that
superframe's own header on both outputs: the candidate of the later output is
ready by step ``n + HB + 4``, and a candidate from the next header of the
earlier output is not visible before step ``n + Lb + HB + 3 - floor(16/S)``.
Between headers the pilots carry every change of the quarter turn (Cycle Slips
section).

Each later header resolves the quarter turn again, with the correction tags of
its own symbols. A second set of four counts per output takes the header
symbols of the aligned blocks in the alignment stage, where every tag is
final, with the vote ``(v - t) mod 4`` of a symbol with tag ``t``. It counts
only blocks that are valid, and it forms runs and a majority by the rules
above. The votes of block ``m`` are counted in step ``m + SEG_BLOCKS + 6``.
When a run ends there with a count of at least 32, its majority ``K`` is
held, and when it equals the ``K`` of the previous run that formed one since
the last anchor of a candidate, it is marked fresh from step
``m + SEG_BLOCKS + 7`` on. At a block with ``sf_start`` that passes to the
rotator while the block before it was released, a fresh ``K`` becomes the
anchor, ``v0 = K`` and ``t0 = 0``, and is no longer fresh. Every anchor of a
candidate clears the mark and the previous ``K``. A ``K`` whose run ends in the step of an anchor is marked
fresh after that anchor. A header destroyed by noise leaves the anchor and the
previous ``K`` alone.

With a fresh ``K`` the rotation of a symbol with tag ``t`` is ``K + t``. Two
headers must agree because a slip shortly before a header that is taken more
than 127 symbols after the header leaves that header's tags without the slip,
so its ``K`` alone would count the slip twice. Without slips every ``K``
equals the anchor of the release and the rotation does not change.

A rotation of ``v`` multiplies the symbol by ``j^-v``. A negated rail mirrors
its level index on the square grid, ``i`` becoming ``L - 1 - i``, which is
``i xor m`` with the mask ``m = L - 1`` of the format of the block. The
following table gives the rotated symbol and decision, with ``I = dec[2:0]``
and ``Q = dec[5:3]`` as they arrive from dl_cpr.

.. list-table:: Quarter-turn rotation
   :header-rows: 1

   * - ``v``
     - ``r.re``
     - ``r.im``
     - ``dec[2:0]``
     - ``dec[5:3]``
   * - 0
     - ``re``
     - ``im``
     - ``I``
     - ``Q``
   * - 1
     - ``im``
     - ``-re``
     - ``Q``
     - ``I xor m``
   * - 2
     - ``-re``
     - ``-im``
     - ``I xor m``
     - ``Q xor m``
   * - 3
     - ``-im``
     - ``re``
     - ``Q xor m``
     - ``I``

The mask is given per format in the following table. The format is ``fmt``
of the rotator's own active configuration, which takes a committed set when
the target block enters the alignment stage, so the whole target block and
every later block are rotated with the new mask (Format Changes at the
Superframe Start section).

.. list-table:: Level mask of the rotation
   :header-rows: 1

   * - ``fmt``
     - Format
     - ``L``
     - ``m``
   * - 0
     - QPSK
     - 2
     - 1
   * - 1
     - 16QAM
     - 4
     - 3
   * - 2
     - 64QAM
     - 8
     - 7
   * - 3
     - as QPSK
     - 2
     - 1

A negation saturates, so -512 becomes 511, and both decide to the outer level
of their sign. A rail value exactly on a decision threshold was decided to the
upper level by dl_cpr, so its mirror can differ from a new decision of the
negated value. The rotated ``dec`` is the mirror of the decision of dl_cpr in
every case and is never decided again.
``ksb`` is not rotated. ``stat.frame_rot[p]`` is the rotation of lane 0 of
polarization ``p`` (0 for X, after the swap) in the most recent block with
``sf_start`` at the rotator, released or not.

Release
~~~~~~~

The output path releases the blocks of a lock only from a superframe start
whose anchor counts, that is at which both outputs take a settled candidate.
With ``valid``, ``sf_start`` and ``abort`` the controller flags of the block
that passes to the rotator, ``settled[o]`` the settled flag of the candidate
of output ``o`` in that step and ``rel`` the ``out.valid`` of the block before
it (0 after reset), the flags on ``out`` are the following:

* ``out.valid = valid and (rel or (sf_start and settled[0] and settled[1]))``
* ``out.sf_start = sf_start and out.valid``
* ``out.abort = abort and rel``

A superframe start that is not released still anchors the rotator, so the
rotator takes the candidate again at every superframe start until one is
released, and the released superframe is turned by the candidate of its own
header. Blocks before the release are invalid on ``out``, so dl_demap and
the estimator of dl_mon ignore them and no abort is sent for them. The
release holds until the controller makes a block invalid (a slip, a change of
``L``, a loss of lock or a restart), and every new lock is released by the
same rule. dl_foe keeps ``sb.fo_final`` set through tracking, also through a
format change or a re-mapping, so a relock after a slip is released at its
first superframe start and a format change does not interrupt the output.
A restart of acquisition, including one after a lock lapse, and a datapath
reset clear the tag, which is set again only by two lock windows in a row
that find the frequency settled (Carrier Recovery, section 2.14). The
output of the new acquisition is therefore released only from a header
decided after that.

dl_demap opens a superframe on the port only with a released block that
carries ``sf_start`` and entered while ``ctl.track`` of dl_mon was set (Soft
Demapping and Output, Pilot Removal and Packing). For 16QAM and 64QAM
``ctl.track`` follows the entry into ACQ_TRACK by the release dwell (Monitor,
Controls), which the start-up settings set so that DD-LMS has converged by its
end. The first superframe on the port is then the first superframe start
released by the rule above at or after the end of the dwell, and its pairs are
valid LLRs of the settled link. The dwell counts again from every entry into
ACQ_TRACK, so the same holds after every restart.

Alignment and Swap
~~~~~~~~~~~~~~~~~~

The earlier output ``1 - ref`` is delayed by ``d`` symbols: lane ``l`` of its
aligned block is the symbol ``d`` positions before lane ``l`` of the same block
on the same output, which reaches into up to ``WAIT`` earlier blocks. The later
output is not delayed. After the rotation, ``out`` lane data of output 0 is
the X polarization, taken from output ``swap``, and output 1 is the other.
``r``, ``dec`` and ``ksb`` of a symbol move together, so the marks stay with
their symbols. The alignment uses the ``swap``, ``ref`` and ``d`` that the
controller held when it evaluated the block.

Slips
-----

A slip marks the first block after the lost symbols with ``sb.slip`` and the
count ``sb.slip_syms``. In TRACK the marked block is invalid and carries
``out.abort`` when the block before it was valid, so dl_demap closes the open
superframe with the abort flag. The controller then realigns. The header of
``ref`` now starts at lane ``s = (S - (slip_syms mod S)) mod S``, and the
controller goes to SHIFT with the request count and direction of the PAIR
table for that ``s``. ``map.valid`` falls. After CONFIRM the controller enters
TRACK again with a new mapping, and output resumes at the first superframe
start that meets the ``aligned`` rule and the release rule, which dl_demap
marks with its
discontinuity flag. When ``slip_syms`` is saturated the realignment is wrong,
CONFIRM times out and the controller searches again.

Cycle Slips
-----------

dl_cpr unwraps its phase estimate in quarter turns, and a noisy estimate can
take a quarter-turn step that the carrier did not take. The symbols after such
a step are turned by a quarter turn against the header rotation. This is a
cycle slip. Every step of the unwrap sets ``in.jump`` on its symbol, so a slip
always carries a flag, while most flags belong to true phase wraps. dl_frame
finds the slips at the pilots on each output before the X/Y alignment and
turns the affected symbols back at the rotator.

Pilot Decisions
~~~~~~~~~~~~~~~

The pilots of a block are decided in stage 1, in lane order and separately for
each output. A pilot is a symbol of a live block with
``ksb.mark = MARK_PILOT``, and its quadrant is the hard decision of ``r·p*``,
``q = (idx(c(r)) - idx(known)) mod 4``, as for the rotation votes. Each output
holds the following state, cleared by reset and in every step whose stage 1
block is not valid.

.. list-table:: Decision state per output
   :header-rows: 1

   * - State
     - Meaning
   * - ``primed``
     - A pilot inside its cone has been decided since the state was cleared
   * - ``turn``
     - Decided quadrant of the pilots (2 bits)
   * - ``flag``
     - A ``jump`` flag was seen after the previous pilot, and the position of
       the last one
   * - ``pend``
     - The previous pilot differed from ``turn`` without a slip, and its
       quadrant
   * - ``prev``
     - Position of the previous pilot
   * - ``total``
     - Sum of all slips modulo 4 (2 bits, cleared by reset only)

A block is decided only when it is valid, that is when the lock controller
set its ``valid`` flag (Block Flags section), because after a slip or a change
of ``L`` dl_foe keeps marking pilots with its old mapping until a new one is
taken. In a step whose stage 1 block is not valid no flag is taken and no
pilot is decided. The
positions of flags and pilots count the symbols of every block record, void
blocks included. ``jump`` of a symbol is taken before the pilot decision of
the same symbol.

A noise error leaves ``r·p*`` close to a quadrant boundary, while a slip puts
it near the centre of the wrong quadrant. A pilot is therefore in the cone of
its quadrant when the minor component of ``r·p*`` is less than 9/16 of the
major one, which is 29.4 degrees either side of the quadrant centre. Because
every pilot is a QPSK point, the quadrant centres of ``r·p*`` are the
diagonals of ``r``, and the cone is tested on ``r`` itself as
``16·|y - x| < 9·(x + y)`` with ``x = |r.re|`` and ``y = |r.im|`` (-512
gives 512).

A pilot with quadrant ``q`` is decided by the first rule of the following
table that applies.

.. list-table:: Pilot decision rules
   :header-rows: 1

   * - Condition
     - Result
     - Start of the correction
   * - ``primed`` is clear and the pilot is outside its cone
     - No slip, the state is kept
     - none
   * - ``primed`` is clear
     - ``turn = q``, ``primed`` is set, no slip
     - none
   * - ``q = turn``
     - No slip, ``pend`` is cleared
     - none
   * - The pilot is outside its cone
     - No slip, the state is kept
     - none
   * - ``flag`` is set
     - Slip
     - The last flagged symbol
   * - ``pend`` is set with the quadrant ``q``
     - Slip
     - The previous pilot
   * - Otherwise
     - No slip, ``pend`` is set with ``q``
     - none

A slip turns by ``delta = (q - turn) mod 4``, then sets ``turn = q``, adds
``delta`` to ``total`` and clears ``pend``. After every pilot that was not
kept outside its cone, ``flag`` is cleared and ``prev`` is set to the pilot.
A pilot that differs from ``turn`` only by noise is therefore not a slip,
unless the next pilot repeats the same quadrant. The state stays unprimed
until a pilot falls inside its cone, because a noise error taken as ``turn``
would make the second correct pilot after it declare a slip that no later
pilot undoes. A pilot outside its cone leaves ``flag``, ``pend`` and ``prev``
as they were, as if it were not a pilot. A slip whose first pilot falls outside the cone is then taken at the
next pilot from the same flag, so the correction still starts at the flagged
symbol. Treating such a pilot as agreeing would clear the flag and leave the
slip to the repeat rule one pilot later, with the start at a pilot.
A start more than 127 symbols before the pilot is moved to the
symbol 127 positions before the pilot, so a correction never reaches outside
the segment buffer. In the full build a block can hold two pilots of an
output, and both are decided in the step. The pilots of an output are found
by priority encoders and decided in lane order in up to four slots per block,
which covers every lane of the reduced build. A further pilot in the same
block would not be decided, and the pilot period of at least 16 symbols rules
it out.

The following table gives three probabilities per pilot on an AWGN channel at
the target SNR. The hard decision of ``r·p*`` is wrong with probability
``1 - (1 - Q(a/sigma))^2``, where ``a`` is the component amplitude of the
pilot and ``sigma`` the noise deviation per component. The pilot power equals
the data power, so ``a/sigma`` is ``sqrt(Es/N0)`` in every format. A wrong
pilot is taken for a slip only inside the cone of another
quadrant, and a slipped pilot is missed when it falls outside the cone of its
new quadrant. The last two columns integrate the phase density of the pilot
over the cones. The SNR points are the target of QPSK and the BER of 1e-3 of
the square formats with Gray mapping.

.. list-table:: Pilot decisions at the target SNR
   :header-rows: 1

   * - Format
     - Eb/N0 (dB)
     - Es/N0 (dB)
     - ``a/sigma``
     - Wrong decision
     - Wrong, inside a cone
     - Slip missed
   * - QPSK
     - 7.0
     - 10.0
     - 3.17
     - 1.5e-3
     - 9.2e-5
     - 2.8e-2
   * - 16QAM
     - 10.5
     - 16.5
     - 6.68
     - 2.3e-11
     - 1.8e-16
     - 3.6e-6
   * - 64QAM
     - 14.8
     - 22.6
     - 13.5
     - 1.8e-41
     - 4.4e-62
     - 8.5e-21

After the state is cleared, the first pilot inside a cone primes ``turn``. A
wrong one sets a wrong ``turn``, and the next two pilots declare a false slip
by the repeat rule. The slip turns every later symbol of the output until two
headers agree on the rotation again. This happens with the probability of a
wrong pilot inside a cone, 9.2e-5 each time the state is cleared for QPSK at
the target. A primed pilot that is wrong inside a cone becomes a false slip
only when a ``jump`` flag falls in the same pilot gap, or when the next pilot
of the output is wrong inside the same cone (below 1e-8 per QPSK pilot at the target). A false
slip turns the symbols from its start to the next pilot the wrong way. That
pilot only sets ``pend``, and the pilot after it repeats the quadrant and
turns the symbols back from the next pilot on, so a false slip gives two slip
events one pilot apart. A
slip missed at its first pilot is taken at the next one, and is missed at
both with a probability of 7.8e-4 for QPSK at the target.

Correction Tags
~~~~~~~~~~~~~~~

Every symbol carries a 2-bit correction tag ``t`` per output from stage 2 to
the rotator. A block entering the segment buffer takes ``total`` of its output
as it was before the pilots of the block were decided. A slip then adds its
``delta`` modulo 4 to the tag of every symbol of its output from the start of
the correction on, both in the segment buffer and in the block being
decided. The symbols after the pilot keep the new phase
through ``total``. The tags are reset to 0 and follow their symbols through
the X/Y alignment. They do not depend on the format, so a correction that
reaches back over a format change turns the symbols of both formats, each
decision with the mask of its own block.

At the rotator each output holds an anchor, the candidate ``v0`` and the tag
``t0`` of lane 0 of the output in the anchoring block (Rotation Votes
section). A symbol with tag ``t`` is rotated by ``(v0 + t - t0) mod 4``. A
block that anchors uses the new ``v0`` and ``t0`` itself.

The following table lists the signals of the correction.

.. list-table:: Correction signals
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``in.jump[o][l]``
     - 1
     - Quadrant step of dl_cpr at the symbol
   * - ``ksb.mark``, ``ksb.known``
     - 2, 2
     - Pilot mark and pilot code of the symbol
   * - ``q``
     - 2
     - Quadrant of ``r·p*`` at a pilot
   * - ``delta``
     - 2
     - Quarter turns of a slip, ``(q - turn) mod 4``
   * - Start, pilot
     - 8, 8
     - Symbols back from the last lane of the block being decided, the start
       at most 127 more than the pilot
   * - ``t``
     - 2
     - Correction tag of a symbol and output
   * - ``v0``, ``t0``
     - 2, 2
     - Anchor of the rotator per output
   * - ``stat.frame_cslip[p]``
     - 1
     - Slip pulse of polarization ``p``

The correction adds no step to the latency, which stays ``LAT_FRAME``.

Slip Events
~~~~~~~~~~~

``stat.frame_cslip[p]`` pulses in the cycle after the step in which a pilot of
polarization ``p`` (output ``p xor swap``, with ``swap`` of the last pair
found) was decided a slip. Two slips of one output in one block give one
pulse. dl_mon counts the pulses per polarization, sets
ERR_STATUS.CYCLE_SLIP, and counts a cycle slip in its slip-burst window, so a
burst over ACQ_LIMIT.SLIP_BURST restarts the acquisition.


Status
------

dl_frame drives the following fields of ``stat``. Pulses last one cycle, the
cycle after the step in which the block was evaluated.

.. list-table:: Status of dl_frame
   :header-rows: 1

   * - Field
     - Meaning
   * - ``frame_lock``
     - State is TRACK
   * - ``frame_hdr_seen``
     - Pulse, header confirmed or found at its expected place in TRACK
   * - ``frame_hdr_miss``
     - Pulse, header missing at its expected place in TRACK
   * - ``frame_loss``
     - Pulse, miss limit reached
   * - ``frame_swap``
     - ``swap`` of the last pair found
   * - ``frame_rot[p]``
     - Rotation applied to polarization ``p`` at the rotator
   * - ``frame_offset``
     - ``offset`` of the last pair found, signed
   * - ``frame_cslip[p]``
     - Pulse, cycle slip of polarization ``p`` (Slip Events section)
   * - ``sf_valid``
     - State is TRACK
   * - ``sf_seq``
     - Sequence number of the most recent superframe start of the later
       output, set to ``B - (HB - 1)`` at the confirmation and to ``B`` at
       each block with ``x = 0``

Format Changes at the Superframe Start
--------------------------------------

A commit aimed at a superframe start takes effect at header symbol 0 of that
superframe on each output. After the X/Y alignment that symbol is lane 0 of
the target block on both outputs, so the units behind the alignment switch at
the block boundary. The rotator of dl_frame and dl_demap take the committed
set when block ``cfg_if.target`` enters their first stage and use it for that
whole block and every later one, so no symbol of one format is rotated or
demapped with the mask or grid of the other. dl_mon applies it at its own
block as the Monitor section states. Ahead of the alignment the earlier output ``1 - ref`` starts the
same superframe ``d`` symbols before the later output, which can be up to
``WAIT`` blocks earlier. dl_frame therefore publishes on ``sfs`` where each
output starts a superframe, counted back from the block in which the later
output starts it, and dl_cpr and dl_err select their format-dependent settings
per lane and output from it.

The published start is given in the following table, with ``d_o = d`` for
output ``1 - ref`` and ``d_o = 0`` for output ``ref``.

.. list-table:: Superframe start on sfs
   :header-rows: 1

   * - Field
     - Width
     - Value
   * - ``sfs.start[o].back``
     - ``SF_BACK_W`` (4)
     - ``ceil(d_o / S)``, blocks before the start block of the later output
   * - ``sfs.start[o].lane``
     - ``SF_LANE_W`` (``log2(S)``)
     - ``(S - d_o mod S) mod S``, lane of header symbol 0 in that block

``ref`` and ``d`` are those of the last pair found, so the start follows
``stat.frame_offset`` (``k``, with ``ref = 1`` when ``k > 0`` and
``d = abs(k)``). The fields are registered, so a pair taken in the step of
cycle ``c`` shows on ``sfs`` from cycle ``c + 2``. They are zero after a
reset and hold through slips and loss of lock until the next pair.

A unit ahead of the alignment selects per lane when it takes a block into its
first stage. Let ``n`` be the block sequence number on its input in that step,
``T = cfg_if.target`` and ``F(o) = T - sfs.start[o].back`` (modulo 2^16).
``T`` and ``sfs`` are registered in the unit, so they are the values of the
cycle before the step, while ``cfg_if.pend`` is that of the cycle of the step.
A pair taken in the step of cycle ``c`` therefore reaches a step in cycle
``c + 3`` or later. Lane ``l`` of output ``o`` takes the committed set when
``cfg_if.pend`` is high and one of the following holds.

* ``n = T``
* ``seq_ge(n, F(o))``, ``n /= F(o)`` and ``seq_ge(n, T)`` is false
* ``n = F(o)``, ``n /= T`` and ``l >= sfs.start[o].lane``

A lane that takes the committed set uses the format-dependent fields of
``cfg_if.cfg``, and every other lane uses those of the active configuration of
the unit. The active configuration changes at the target block as a whole, so
blocks after it use the new set through it. In terms of symbols, position
``n*S + l`` of output ``o`` takes the new setting from ``T*S - d_o`` on. A commit made while ``stat.sf_valid`` is low follows
the same rule with the published start.

The selected fields are listed in the following table. Every other field,
``cpr_bps``, ``err_mode`` and ``err_force`` included, applies to whole blocks
from the target block.

.. list-table:: Fields selected per lane
   :header-rows: 1

   * - Unit
     - Fields
     - Use
   * - dl_cpr
     - ``fmt``
     - Decision grid, grid of the phase search distances, estimator
   * - dl_err
     - ``fmt``, ``cma_radius``
     - Error mode (Equalizer, section 5.1), decision grid of DD-LMS, rings
       of RDE, radius of CMA

The selection is a register per lane and output that takes one of two values
in the step in which the block enters the unit. It travels with the symbol
like the block settings, so the latency of dl_cpr and dl_err, the update
delay and the input-to-LLR latency do not change. dl_foe runs one frequency
loop for both outputs and decides no symbol, so it keeps the block select of
its detector at the target block.

Clock Gating
------------

The block data of the output path holds between steps, so its clock is
gated. The gated banks are listed in the following table.

.. list-table:: Gated banks of dl_frame
   :header-rows: 1
   :widths: 22 38 40

   * - Module
     - Bank
     - Gate enable
   * - dl_frame_path
     - Input register, alignment history, aligned and turned blocks
     - Step
   * - dl_frame_delay
     - Segment buffer and output delay when held in flops
     - Step

A segment buffer longer than eight blocks is the RAM wrapper, written on
the step. The lock controller, the search, the vote and the cycle-slip
registers run on ``clk``.
