..
   =============================================================================
   implementation.rst : ASAP7 synthesis, RAM macros and layout
   =============================================================================

Implementation
==============

The block is implemented on the ASAP7 predictive PDK with
OpenROAD-flow-scripts, Yosys with the slang front end and the RVT cell
library. Every figure below is at the clock of 2,777 ps (360 MHz). The reduced
build (8 lanes, 8 taps) is the implementation vehicle because the full build
exceeds what the build host can synthesize whole. The flow files are in
``syn``.

RAM Macros
----------

The RAM wrappers ``dl_ram_1r1w`` and ``dl_ram_1p`` keep an array of up to
4,096 bits in flops and place ASAP7 macros for a larger one. The macro is chosen
by depth, and as many macros are placed side by side as the width needs. The
selection is given in the following table.

.. list-table:: Macro selection
   :header-rows: 1
   :widths: 20 20 60

   * - Wrapper
     - Depth
     - Macro
   * - ``dl_ram_1r1w``
     - up to 32
     - ``fakeregfile_32x46``
   * - ``dl_ram_1r1w``
     - 33 to 128
     - ``fakeregfile_64x64`` up to 64 words, ``fakeregfile_128x64`` above
   * - ``dl_ram_1p``
     - up to 2,048
     - ``fakeram7_64x256``, ``fakeram7_128x64``, ``fakeram7_256x32`` or
       ``fakeram7_2048x39``, the smallest that holds the depth

A deeper array stops elaboration with an error. In both the flop and the macro
form the read is registered, ``rdata`` holds while no read is made, and a read
of the address being written returns the old word. dl_frame_delay reads and
writes one row on every step and depends on this last rule. The macros have no
simulation model in the PDK, so one per macro is kept under
``rtl/common/asap7`` and left out of the synthesis file lists.

The arrays behind the wrappers are listed in the following table.

.. list-table:: Arrays behind the RAM wrappers
   :header-rows: 1
   :widths: 34 14 22 30

   * - Array
     - Build
     - Words x bits
     - Implementation
   * - dl_grad delay line
     - reduced
     - 64 x 576
     - 9 x ``fakeregfile_64x64``
   * - dl_grad delay line
     - full
     - 64 x 3,456
     - 54 x ``fakeregfile_64x64``
   * - dl_demap output FIFO
     - reduced
     - 16 x 249
     - flops
   * - dl_demap output FIFO
     - full
     - 16 x 1,957
     - 43 x ``fakeregfile_32x46``
   * - dl_frame segment buffer
     - reduced
     - 32 x 124
     - flops
   * - dl_frame segment buffer
     - full
     - 5 blocks
     - register chain

The elastic buffer, the pilot banks and the dl_foe and dl_cpr delay lines stay
in flops outside the wrappers. The elastic buffer takes up to ``LANES+2``
samples per step at any offset, and dl_foe reads both pilot banks in parallel,
which no macro of the PDK offers.

Constraints
-----------

One constraint file serves dl_top and every unit. Each port is taken to face a
flop on the same clock tree, and the other side keeps a fifth of the period.
The constraints are given in the following table.

.. list-table:: Layout constraints
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Clock
     - ``clk``, 2,777 ps, uncertainty 50 ps (setup) and 10 ps (hold)
   * - Corners
     - WC (SS, 0.63 V, 100 °C) and BC (FF, 0.77 V, 25 °C)
   * - Input delay
     - 555 ps maximum, 140 ps minimum
   * - Output delay
     - 555 ps maximum, 0 ps minimum
   * - Input drive and output load
     - ``BUFx2_ASAP7_75t_R`` and 2 fF
   * - Exceptions
     - None

The minimum input delay covers the clock insertion delay that the unit's own
tree adds after CTS, so the inputs need no hold buffers. The resets and the
block steps are timed like any other net because the flow buffers them in
placement. The synthesis-only flow (``make synth-<unit>``) times before
placement and excludes them instead.

Synthesis
---------

Every unit is synthesized on its own by the flow's synthesis step and timed
with OpenSTA at the slow corner before placement, with an ideal clock and no
wire delay. The resets and the block steps are excluded there because they
are buffered only in placement. ``make synth SYN_BUILD=reduced`` runs the
twelve units one after another with a limit of one hour each. The results of
the RTL of this release are given in the following table.

.. list-table:: Unit synthesis, reduced build (``make synth SYN_BUILD=reduced``)
   :header-rows: 1
   :widths: 16 14 14 56

   * - Unit
     - Cells
     - Worst slack
     - Result
   * - dl_csr
     - 23,850
     - +854 ps
     - No failing endpoint. The worst path runs through the unit from the
       input ``form.rel_seq`` to the output ``regs.status_clear``.
   * - dl_mon
     - 28,807
     - +507 ps
     - No failing endpoint. The worst path runs from the input ``err.e`` to
       the group counter.
   * - dl_frame
     - 68,907
     - +864 ps
     - No failing endpoint. The worst path runs through the pilot slip
       decisions of the four lanes to a correction tag. Timed before the
       decisions were restructured.
   * - dl_demap
     - none
     - none
     - Synthesis stopped at the netlist check on an unmapped power cell,
       which ``2 ** n`` with a signal exponent in dl_demap_llr left. The
       level index is now formed with a shift.

The other units have no figures for this release. The twelve runs share one
synthesis slot with other runs, and the build host was loaded
above 15 on eight cores, so the reduced run of dl_demap alone took 17 minutes
and the batch did not reach the units after dl_frame.

The full build was synthesized for dl_frame only, with
``make synth-frame SYN_BUILD=full``. The result is given in the following
table.

.. list-table:: dl_frame synthesis, full build (``make synth-frame SYN_BUILD=full``)
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Cells
     - 414,170
   * - Worst slack
     - -4,346 ps
   * - Total negative slack
     - -2,840,762 ps
   * - Failing endpoints
     - 672, all in dl_frame_slip
   * - Run time
     - 2,017 s

The worst path starts at the stage 1 record register of dl_frame_path and
passes the pilot decisions of all 32 lanes in turn, about 140 cell levels and
7,116 ps, before it reaches a correction tag. The failing endpoints are the
correction tags (636), the decision state (34) and the slip pulses (2).
dl_frame_slip now finds the pilots of each output with priority encoders and
decides only those, in up to four slots in lane order, while the last
``jump`` flag before each pilot is found in parallel. At the least pilot
period of 16 symbols a block holds at most two pilots of an output. Four
slots cover every lane of the reduced build, so its logic is unchanged, and
a checker assertion fails if a block ever holds more pilots than slots.
The restructured dl_frame_slip passes ``make unit-frame``. Synthesized on
its own at full size (``make synth-frame_slip SYN_BUILD=full``), it holds
36,726 cells and still fails by 209 ps at 627 endpoints, the worst 200 of
them correction tags. Its worst path is 47 cells and 2,407 ps long from an input to
a tag, against 7,116 ps before the change. That run charges every input with
the unit budget of 555 ps, while in dl_frame the inputs of dl_frame_slip come
straight from flops of dl_frame_path, so the full dl_frame must be
synthesized again to give the slack in place.

``SYN_BUILD=slice`` builds 16 lanes with the full build's 24 taps and the
full build's word lengths. Eight lanes do not elaborate with 24 taps, because
the equalizer window needs ``MAX_TAPS / 2 + 1`` lanes. The slice elaborates,
and every derived constant keeps its meaning, but it has not been
synthesized.

Multiplier Area
---------------

The multiplier arrays are written so that synthesis builds small product
trees. A complex product of two wide operands uses three real multipliers, and
a sum of products is written as one expression, so that it maps to one
compressor tree and one carry-propagate adder. Every word is as long as the
range of its value requires. The synthesis configurations of dl_mimo, dl_grad,
dl_interp, dl_cpr and dl_foe select Booth-encoded multipliers. None of these
changes alters a value, so every unit stays bit-exact against the bit-true
model and keeps its latency.

The changes in dl_interp, dl_cpr and dl_foe are given in the following table.

.. list-table:: Multiplier changes in dl_interp, dl_cpr and dl_foe
   :header-rows: 1
   :widths: 14 22 64

   * - Unit
     - Arithmetic
     - Change
   * - dl_interp
     - Horner steps
     - A2, A1 and Y are held in 18, 17 and 11 bits, so the two later
       multipliers by M take 18 and 17 bits instead of 19.
   * - dl_foe
     - Fourth-power detector
     - The parts of ``s`` and ``z`` are held in 13 bits, so the second
       square multiplies 14 by 14 and 13 by 13 bits instead of 16 by 16 and
       15 by 15.
   * - dl_cpr
     - Viterbi-Viterbi fourth power
     - The sum and difference of ``s`` are held in 16 bits, so the real part
       of the second square multiplies 16 by 16 bits instead of 17 by 17.
   * - dl_cpr
     - BPS rotations
     - Each rotated rail is one adder tree over the reduced symbol shifted by
       the canonical signed digits of ``C[k]`` and ``S[k]``, with its rounding
       constant. The 68 constant products per symbol and their sums are gone.
   * - dl_cpr
     - BPS distances
     - Each distance sums the bit products of its two 5-bit squares in one
       tree, with every cross product taken once at double weight.

The derotation of both units already uses three real multipliers. The
differential products of the frequency detector and of the data-aided detector
keep four, because with Booth encoding the three-multiplier form needs 11-bit
pre-added operands and came out larger in a Yosys comparison.

The results of ``make synth-<unit> SYN_BUILD=reduced`` on the changed RTL
are given in the following table. The same target on the RTL before the
changes, which gives the before figures, had not reached these three units
when this release was made, so no before figure is given.

.. list-table:: Synthesis after the multiplier changes, reduced build (``make synth-<unit> SYN_BUILD=reduced``)
   :header-rows: 1
   :widths: 16 16 18 16 34

   * - Unit
     - Cells
     - Cell area
     - Worst slack
     - Result
   * - dl_interp
     - 182,673
     - 22,400 µm²
     - +721 ps
     - Timed, no failing endpoint
   * - dl_foe
     - 190,707
     - 22,500 µm²
     - +843 ps
     - Timed, no failing endpoint
   * - dl_cpr
     - not run
     - none
     - none
     - Queued behind other synthesis runs and stopped before it started

Whole-Block Timing
------------------

The reduced dl_top holds about 2.2 million cells and is too large to
synthesize flat. ``make synth-top`` builds it bottom up instead. The top-level
glue (the datapath reset flop, the two step replicators and the interface
wiring) is synthesized with the units as black boxes, and OpenSTA links it
with the unit netlists of ``make synth`` and times the whole block flat at the
slow corner at 360 MHz. Only data pins are timed, as in the unit runs, so the
resets and steps are cut at the unit pins. Every path between two units is
timed in this way, while the netlists inside the units are those of the
per-unit runs.

``make synth-top SYN_BUILD=reduced`` needs the netlists of all twelve units
and runs after the unit batch. The batch did not finish for this release, so
there is no worst slack of dl_top and no figure for a path between units. The
target fails when a unit is linked as a black box or when no path between
units is timed. Yosys merges the step replica flops of the glue into one per
replicator, so the glue netlist does not yet keep the replication.

Layout
------

``make pnr`` runs the stock flow on dl_top of the reduced build and
``make pnr UNIT=<unit>`` on one unit, both from the same configuration and
constraint file. The reduced dl_top holds about 2.2 million cells, while about
30,000 cells route in an hour on the build host, so the reduced build is laid
out unit by unit. Only dl_csr, the smallest unit, has been run so far. The
core is sized for 35 % utilization because the unit has 4,214 boundary pins,
which are placed one track apart on M4 and M5.

The dl_csr run of this release completed placement, CTS and global route.
Detailed routing reached 50 % of its first iteration with 1,707 open
violations after 24 minutes, at a peak of 8.0 GB, and was then stopped,
because at that rate the later iterations could not finish within the time
available. Two earlier runs of detailed routing stopped in the same iteration,
so no DRC count exists. The timing and power of the global-route database are
given in the following table. They come from ``make pnr-report UNIT=csr`` and
use placement-based parasitics.

.. list-table:: dl_csr timing and power, reduced build, after global route (``make pnr-report UNIT=csr``)
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - WC
     - BC
   * - Worst setup slack
     - +488 ps
     - +1,078 ps
   * - Worst hold slack
     - +0.3 ps
     - +0.3 ps
   * - Total power
     - 3.20 mW
     - 5.17 mW

The size of the same database is given in the following table.

.. list-table:: dl_csr size, reduced build (``make pnr UNIT=csr``)
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Cells after synthesis
     - 23,850
   * - Cells after CTS
     - 30,066
   * - Cell area after global route
     - 3,830 µm²
   * - Core area
     - 9,374 µm²
   * - Utilization
     - 41 %

CTS inserted 1,853 hold buffers and reached a setup skew of 103 ps. The flow's
own timing of the global-route database, with global-route parasitics, gives
+435 ps setup and +36 ps hold as the worst over both corners.

dl_mon and dl_demap have not been laid out, because dl_csr held the single
layout slot until the attempt at dl_top.

One attempt at the whole reduced dl_top was made with ``make pnr UNIT=top``
under a 12 GB address-space limit (``prlimit --as``), so that it could not
take the build host down. The flow's canonicalization took 1 minute 42
seconds at a peak of 1.1 GB. The synthesis step then ran for 17 minutes and
reached the resource-sharing pass of the coarse synthesis at a peak of 3.9 GB,
well below the limit. It was stopped there because the build host had no
memory left for the other jobs and the time available was ending. No stage
after synthesis was started, so dl_top has no layout figure.

Netlist Check
-------------

``make gate UNIT=<unit>`` runs a top-level test on the RTL with a recorder
bound to the unit, then replays the recorded inputs into the unit netlist in
Icarus with the ASAP7 RVT cell models. The netlist starts from X. Every output
must be known on the first cycle after ``rst_n`` is released and must equal
the recording on every later cycle.

The check was run on the dl_csr netlist of this release after global route,
with the clock tree and the hold buffers in the netlist, and with
``top_regs`` as the test. The result is given in the following table.

.. list-table:: dl_csr netlist check (``make gate UNIT=csr``)
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Netlist
     - after global route (``5_1_grt``)
   * - Cycles replayed, compared after reset
     - 1,074, 1,058
   * - Mismatching cycles
     - 0
   * - Outputs unknown after reset
     - 0
