..
   =============================================================================
   overview.rst : block structure, time bases and budgets
   =============================================================================

Functional Overview
===================

Dalian-DSP is the receive DSP for one digital subcarrier of a dual-polarization
coherent link. Each clock it accepts one block of ``LANES`` complex samples per
polarization with 8-bit I and Q, and it returns the soft bits of up to
``SYMBOLS = LANES/2`` dual-polarization symbols to the FEC on an AXI4-Stream
port. It is configured over APB4. One instance runs on one clock, nominally
360 MHz, and the APB port is synchronous to it.

Two builds are made from one source. The sizes are fixed in ``dl_pkg`` and
selected by a define.

.. list-table:: Builds
   :header-rows: 1

   * - Build
     - Define
     - LANES
     - SYMBOLS
     - MAX_TAPS
     - Use
   * - Full
     - (none)
     - 64
     - 32
     - 24
     - Product, synthesis, tracking and latency targets
   * - Reduced
     - ``DL_REDUCED``
     - 8
     - 4
     - 8
     - Layout, most simulation, mutants
   * - Formal
     - ``DL_FORMAL``
     - 4
     - 2
     - 8
     - Proofs only

Data path
---------

The data path is a chain of units. The following table lists them in data
order with the section that specifies each.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Function
     - Domain
   * - dl_ingress
     - DC removal, IQ gain and phase, X/Y skew, AGC
     - sample
   * - dl_ted
     - Gardner detector, PI loop filter, timing NCO
     - sample
   * - dl_interp
     - Farrow interpolator, gearbox, elastic buffer
     - sample, then symbol
   * - dl_mimo
     - 2x2 T/2-spaced butterfly with 2-to-1 decimation
     - symbol
   * - dl_err
     - Equalizer error (CMA, later RDE and DD-LMS)
     - symbol
   * - dl_grad
     - Pruned gradient, tap accumulators, centroid control, freeze
     - symbol
   * - dl_foe
     - Frequency offset estimation, NCO derotation, known symbols
     - symbol
   * - dl_cpr
     - Viterbi-Viterbi phase estimate, unwrap
     - symbol
   * - dl_frame
     - Superframe lock, swap, rotation, X/Y alignment
     - symbol
   * - dl_demap
     - Max-log LLRs, pilot removal, packing, output FIFO
     - symbol, then cycle
   * - dl_mon
     - Acquisition state machine, SNR, counters, interrupt
     - symbol
   * - dl_csr
     - APB4 registers, shadow commit, tap snapshot, pilot memory
     - cycle

Time Bases
==========

Block steps
-----------

The block has two block-stepped domains on the one clock, joined by the
elastic buffer in dl_interp.

* The sample domain steps once in each cycle in which an input block is
  accepted (``s_axis_tvalid`` high). Every register that holds block data or
  loop state in dl_ingress, dl_ted and the front of dl_interp is enabled by
  that step, so a stage holds its content through an input gap.
* The symbol domain steps once in each cycle in which the elastic buffer
  releases a full block of ``LANES`` samples per polarization. The buffer
  releases a block in any cycle in which one is complete, including cycles
  without input. Every register of dl_mimo through the packer of dl_demap, and
  the block counters of dl_mon, are enabled by that step.
* The output FIFO, the AXI4-Stream port and dl_csr run every cycle.

The step of each domain is registered one cycle ahead and replicated, one
flop per consumer. All copies are equal in every cycle.

Determinism
-----------

Block stepping makes every loop close after a fixed number of blocks. The
block output is therefore a function of the input block sequence, the cycle
pattern of input gaps only where it changes the elastic buffer fill (slips),
the FEC backpressure only where it changes the output FIFO fill (drops), the
register writes, and the block at which each write took effect. During
acquisition it also depends on the step in which dl_mon first sees AGC
settling, unless the ACQ_AGC dwell decides the exit, and on the cycles of the
alignment-shift handshakes of dl_frame. The bit-true model depends on this.
Two rules keep it so.

1. Information from the sample domain to the symbol domain travels as
   sideband of the symbol block it belongs to (slips, the shift tag, the AGC
   gain and the timing lock metric). The one exception is ``agc_settled``,
   which dl_mon samples as a level in its step.
2. A request from the symbol domain to the sample domain names the symbol block
   at which it takes effect, a target sequence number at least ``K`` blocks
   ahead of the requester's own block. The gearbox applies it when it forms
   that block. dl_ingress and dl_ted apply it from the first input block that
   enters them in the same step.

Block sequence numbers
----------------------

Every block released by the elastic buffer carries a 16-bit sequence number,
zero for the first block after either reset and incremented by one per block.
Every comparison against a target block uses serial arithmetic: ``a`` is at or
after ``b`` when bit 15 of ``a - b`` (modulo 2\ :sup:`16`) is zero. A target
is never set more than 2\ :sup:`15` blocks ahead.

The sideband of every block also carries a ``live`` bit, set on every block
the elastic buffer releases. Each stage resets its sideband registers, so the
stages that no released block has reached yet hold void blocks with ``live``
clear, sequence number zero and every flag clear. Named-block comparisons,
counters, lock tests and the LLR output ignore void blocks.

Latency and Delays
==================

Unit latencies
--------------

Each unit has a fixed latency in steps of its own domain. A unit with latency
``L`` presents, in a step, the result for the block that was on its input ``L``
steps earlier. At two samples per symbol without input gaps each step is one
cycle. The following table gives the latencies (``dl_pkg`` constants
``LAT_*``).

.. list-table:: Unit latency in steps
   :header-rows: 1

   * - Stage
     - Full build
     - Reduced build
   * - dl_ingress
     - 14
     - 14
   * - dl_interp to elastic buffer output (budget 18)
     - 9
     - 9
   * - dl_mimo
     - 6
     - 5
   * - dl_foe
     - 4
     - 4
   * - dl_cpr (lookahead of 32 symbols)
     - 28
     - 35
   * - dl_frame (segment buffer of 128 symbols)
     - 14
     - 42
   * - dl_demap, packing
     - 12
     - 12
   * - Total
     - 87
     - 121
   * - dl_err (update path only)
     - 6
     - 6
   * - dl_grad (update path only)
     - 8
     - 6

The lookahead of dl_cpr and the segment buffer of dl_frame are fixed in symbols,
so they are longer in blocks in the reduced build. The latency from an input
sample to its LLR at the output port adds the output FIFO and the position of
the symbol in the superframe packing. It is measured by the top-level latency
test and must not exceed 200 cycles.

Update delay D
--------------

The tap update computed from the error of symbol block ``n`` lands in the
active coefficient bank used by block ``n + D``. ``D`` is one constant per
build, the same in every mode.

``D = LAT_MIMO + LAT_FOE + LAT_CPR + LAT_ERR + LAT_GRAD``

This gives D = 52 blocks in the full build and D = 56 in the reduced build.

Cross-domain lead K
-------------------

``K`` must exceed the elastic buffer depth (4 blocks) plus the symbol-domain
depth of the furthest requester. The furthest requester is the end of dl_demap
(dl_mon and the commit logic watch it).

``K = max(D, LAT_MIMO + LAT_FOE + LAT_CPR + LAT_FRAME + LAT_DEMAP) + 4 + 16``

This gives K = 84 blocks in the full build and K = 118 in the reduced build.
The last term is margin for the gearbox write pointer running ahead of the
release.

Named-Block Actions
===================

Configuration commits, tap snapshots, tap loads, gearbox shifts and the
superframe mapping take effect at a named block. A symbol-domain unit applies
the action in the step in which the named block is at its own stage. The
sample domain cannot apply a setting on a symbol boundary, because the symbols
of an input block are not known in advance. dl_ingress and dl_ted therefore
apply a sample-domain setting from the first input block that enters them in
the step in which the gearbox starts writing block ``B`` (the step in which
the first sample of ``B`` is written). The first symbol block built wholly
from such input is marked in its sideband (``smp_cfg``).

Resets
======

The effect of ``rst_n`` and ``CTRL.DP_RESET`` is specified with the interface,
in Resets.

Error Responses
===============

The following table lists each error and the response of the block.

.. list-table:: Errors
   :header-rows: 1

   * - Error
     - Response
   * - Elastic buffer overflow
     - Whole symbols lost, next block marked, counter, sticky bit, interrupt
       source, open superframe closed with the abort flag, realignment
   * - Output FIFO full
     - Beat dropped, counter, sticky bit, interrupt source, rest of the
       superframe discarded and closed with the abort flag, next superframe
       flagged discontinuous
   * - Timing or FOE loop at its range limit
     - Clamped, sticky bit, interrupt source
   * - Header missed beyond the limit
     - Loss of lock, open superframe closed with the abort flag, acquisition
       restarts
   * - No superframe lock in tracking for the ACQ_FRAME timeout
     - Loss of lock counted, acquisition restarts
   * - Datapath reset under traffic
     - Presented beat held until accepted, superframe closed with the abort
       flag, pending named-block actions cancelled and flagged
   * - Unmapped or read-only APB write, COMMIT while pending, or write to a
       locked pilot bank
     - ``pslverr``, no effect

Release Scope
=============

The first release carries every unit in the real top level, end to end with
QPSK, CMA, Viterbi-Viterbi, header lock with swap, rotation and X/Y alignment,
and exactly two samples per symbol. The second adds RDE, DD-LMS, blind phase
search, cycle-slip correction, 16QAM and 64QAM, with every format at one
reference power. Of the third, the 2.0 to 2.5 samples-per-symbol range, the
full frequency range relative to the symbol rate, the singularity guard and
reconfiguration in traffic run at the top level of the reduced build. The
structures are built for the final scope. The known-issues list gives the
state of each part and the targets not yet met.
