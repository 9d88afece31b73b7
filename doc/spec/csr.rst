..
   =============================================================================
   csr.rst : dl_csr register interface specification
   =============================================================================

Register Interface (dl_csr)
===========================

dl_csr is the APB4 slave of the block. It holds the shadow configuration, the
committed configuration with its target block, the tap snapshot and tap load
registers and the two pilot banks. It runs every cycle on ``rst_n`` only, so a
datapath reset (``CTRL.DP_RESET``) leaves its registers and the APB port
working. The register layout is given in the Registers section of the
Interface chapter. The sticky status bits, the interrupt and the counters are
held in dl_mon and reached through the ``dl_mon_if`` link.

Ports
-----

The following table lists the ports of dl_csr.

.. list-table:: Ports of dl_csr
   :header-rows: 1
   :widths: 18 10 20 52

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - Clock and block reset
   * - APB4 signals
     - in, out
     - as dl_top
     - ``psel`` to ``pslverr`` of dl_top
   * - ``cfg_if``
     - out
     - ``dl_cfg_if.csr``
     - Committed set, target block and the two pend flags
   * - ``tap``
     - out
     - ``dl_tap_if.csr``
     - Snapshot and load requests to dl_grad
   * - ``pilot``
     - out
     - ``dl_pilot_if.csr``
     - Both pilot banks, and the bank in use by dl_foe
   * - ``form``
     - in
     - ``dl_form_if.csr``
     - Gearbox start and release points
   * - ``stat``
     - in
     - ``dl_stat_if.mon``
     - Status of the datapath units
   * - ``regs``
     - in, out
     - ``dl_mon_if.csr``
     - Monitor registers, clears and events
   * - ``dp_reset``
     - out
     - 1
     - ``CTRL.DP_RESET``

APB Transfers
-------------

A transfer has a setup phase (``psel`` high, ``penable`` low) and an access
phase (``psel`` and ``penable`` high). dl_csr decodes the address and reads
the register in the setup phase and registers the result, so every transfer
completes without wait states, and the read data is the register value at the
end of the setup phase. A write takes effect at the clock edge that ends the
access phase. ``pprot`` is ignored.

``pready`` is low in every cycle in which ``rst_n`` is low and in the first
cycle after ``rst_n`` rises. An access phase in that first cycle is extended
by one wait state. dl_csr reads the register again in the wait cycle, so the
read data and the error are those of the cycle before the transfer
completes.

``pslverr`` is valid in the access phase and is set in the following cases.
An erroring write has no effect on any register, and an erroring read returns
zero.

.. list-table:: Error responses
   :header-rows: 1
   :widths: 50 15 35

   * - Case
     - Read
     - Write
   * - Address not word aligned (``paddr[1:0]`` not zero)
     - error
     - error
   * - Address not in the register summary
     - error
     - error
   * - Register holding only RO fields
     - no error
     - error, whatever ``pstrb``
   * - CTRL with COMMIT set while COMMIT_PEND, SMP_PEND or COMMIT_WAIT is 1,
       unless DP_RESET is 1 before or after the write
     - n/a
     - error
   * - Shadow register while COMMIT_WAIT is 1
     - n/a
     - error
   * - TAP_CTRL with SNAP_REQ set while SNAP_PEND, or LOAD_REQ set while
       LOAD_PEND
     - n/a
     - error
   * - TAP_CTRL whose new snapshot and load targets are equal, either both
       requested in one write or one against the other pending request
     - n/a
     - error
   * - LOAD_TAP word while LOAD_PEND
     - n/a
     - error
   * - PILOT word of a locked bank
     - no error
     - error

A request bit (COMMIT, CNT_CLEAR, SNAP_REQ, LOAD_REQ) acts only when the
strobe of its byte lane is set, and the error cases that name a request bit
apply only then. ``pstrb`` masks the bytes of RW fields, and of W1C fields
(a byte whose strobe is low clears nothing). ``pstrb`` is ignored in a read.

Shadow Commit
-------------

Software writes the shadow registers, then writes 1 to ``CTRL.COMMIT``. At
the commit the committed set ``cfg_if.cfg`` takes every shadow value,
``cfg_if.target`` takes the target block, ``cfg_if.pend`` and
``cfg_if.smp_pend`` are set, and COMMIT_SEQ takes the target, all at the end
of the cycle in which the commit is applied. The target depends on
``stat.sf_valid`` in that cycle, with ``R`` equal to ``form.rel_seq`` of that
cycle, or zero while ``form.rel_valid`` is low, and ``B = R + LEAD_K``
modulo 2^16:

* If ``stat.sf_valid`` is low, the target is ``B``.
* If ``stat.sf_valid`` is high, the target is the first superframe start at
  or after ``B``, that is the smallest ``T = stat.sf_seq + n*LB`` (modulo
  2^16, integer ``n``) with ``seq_ge(T, B)``. ``LB`` is the superframe length
  in blocks, ``(64 + M*P) / SYMBOLS`` with ``P = pilot_period`` and
  ``M = pilot_groups`` of the committed set before the commit, with the
  division a right shift.

A search register tracks ``T`` in the background. In every cycle it is
settled when ``seq_ge(T, B)`` holds and ``seq_ge(T - LB, B)`` does not, both
judged on its value at the start of the cycle and ``B`` of the cycle. When it
is not settled it adds or subtracts ``LB`` at the end of the cycle. It
restarts from ``stat.sf_seq`` in a cycle in which ``stat.sf_valid`` has just
risen, ``LB`` has changed, or ``stat.sf_seq`` has changed to a value other
than its previous value plus ``LB``, and a restart cycle is never settled.
After a restart the search takes one cycle for each superframe between
``stat.sf_seq`` and ``B``.

The commit is applied in the access-phase cycle of the COMMIT write when
``stat.sf_valid`` is low or the search is settled. Otherwise it waits with
STATUS.COMMIT_WAIT set and is applied in the first later cycle that meets the
same condition. Its shadow values are those of that cycle, and software
cannot change them while COMMIT_WAIT is 1.

``cfg_if.pend`` clears in the cycle after ``stat.demap_step`` is high with
``stat.demap_seq`` equal to the target, which is when the target block has
passed dl_demap. ``cfg_if.smp_pend`` clears after a cycle in which
``form.step`` is high and ``seq_in(form.start_seq, form.start_cnt, target)``
holds. The clear of ``cfg_if.pend`` sets ERR_STATUS.COMMIT_DONE. A symbol
stage applies the set when its own block equals the target while
``cfg_if.pend`` is high, and a sample stage when the gearbox starts the
target block while ``cfg_if.smp_pend`` is high.

Commits in Traffic
------------------

Every shadowed setting can be committed while the link is tracking. No
commit restarts the acquisition by itself, because the acquisition state
machine restarts only for the causes listed in the Monitor section (loss of
superframe lock, a slip burst, a failed SNR test, a state timeout and a lock
lapse). A commit restarts the acquisition only when the new setting makes one
of these causes true. The following table lists the settings that can do so.

.. list-table:: Settings that can restart the acquisition
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Cause
   * - ``snr_floor`` (ACQ_LIMIT)
     - A floor above the link SNR fails the next SNR test.
   * - ``slip_burst`` (ACQ_LIMIT)
     - A lower limit declares a slip burst after fewer slip events.
   * - Header sequence (PILOT_SEL) that differs from the transmitter
     - The headers are no longer found, and the frame loses lock after its
       programmed number of missed headers.
   * - Superframe length (FRAME, ``P`` and ``M``) that differs from the
       transmitter
     - The lock controller searches again from the target block and finds no
       lock, and the acquisition restarts after ``timeout[ACQ_FRAME]`` steps
       in tracking without lock (lock lapse). A zero timeout disables this
       restart.
   * - ``sps`` (SPS), far from the line rate
     - The timing loop loses the symbols, and lock is lost.

The other settings change the processing of the blocks from their target on
and keep lock, provided that the link still closes with them (for example a
step shift inside the stable range of the Equalizer specification).

The block does not number superframes, so software agrees the switching
superframe with the transmitter and learns its block from COMMIT_SEQ.

Datapath Reset
--------------

``dp_reset`` follows ``CTRL.DP_RESET`` from the cycle after the write. The top
registers it once more into the datapath reset, so the units enter and leave
reset one cycle after ``dp_reset`` changes. While ``dp_reset`` is high, and in
the cycle after it falls, dl_csr does the following:

* ``cfg_if.cfg`` takes the shadow values in every cycle, so a commit that was
  pending is applied in full and every unit leaves reset with the shadow set.
  This includes ``pilot_bank``, so a bank swap goes with the rest of its
  commit.
* ``cfg_if.pend``, ``cfg_if.smp_pend`` and STATUS.COMMIT_WAIT are cleared.
  COMMIT_SEQ is kept. ERR_STATUS.COMMIT_DONE is not set.
* A pending snapshot is cancelled and sets ERR_STATUS.SNAP_CANCEL, and a
  pending tap load is cancelled and sets ERR_STATUS.LOAD_CANCEL.

A COMMIT written while ``CTRL.DP_RESET`` is 1 before the write, or in the
same write, is accepted without error and has no further effect, because the
committed set already follows the shadow registers. ``rst_n`` resets every
register of dl_csr to the values of the register map, and the committed set
then equals the shadow set.

Pilot Memory
------------

The two banks are held in flops and presented whole on ``pilot.bank``. The
active bank is the committed ``pilot_bank``. The other bank, the idle bank,
may be written only while ``pilot.foe_bank`` equals the committed
``pilot_bank`` and ``cfg_if.pend`` is low, which is STATUS.IDLE_BANK_WR. After
a commit that swaps the banks, the released bank therefore stays read only
until the target block has left dl_foe and the commit has passed the last
stage. The active bank is never writable. The lock is judged in the access
phase, and a refused write gives PSLVERR and changes nothing.

Tap Snapshot and Load
---------------------

A request names the block at which it takes effect in dl_grad. For a
snapshot the target is SNAP_TARGET when TAP_CTRL.SNAP_AT is 1, else
``R + LEAD_K`` with ``R`` as in the commit rule. A load takes LOAD_TARGET or
``R + LEAD_K`` in the same way. TAP_REQ_SEQ records the target. A software
target must lie less than 2^15 blocks ahead of the block in dl_grad. A target
that has already passed is reached only after the sequence number wraps.

``tap.snap_req`` is held high with ``tap.snap_target`` from the cycle after
the request up to and including the cycle of ``tap.snap_done``. In the cycle of
``tap.snap_done`` every SNAP_TAP word and SNAP_SEQ take ``tap.snap_taps`` and
``tap.snap_seq`` together, and ERR_STATUS.SNAP_DONE is set. A read of one
SNAP_TAP word returns either the whole old word or the whole new word. To
read a consistent set, software reads SNAP_SEQ before and after the words.

The LOAD_TAP words drive ``tap.load_taps`` directly. ``tap.load_req`` is held
with ``tap.load_target`` in the same way until ``tap.load_done``, which sets
ERR_STATUS.LOAD_DONE. The LOAD_TAP words refuse writes while the load is
pending, so dl_grad reads a stable set.

Requests That Meet
------------------

The outcomes are given with the interface, in Requests That Meet.

Monitor Link
------------

``dl_mon_if`` carries the monitor registers from dl_mon to dl_csr and the
register actions back. Its signals are listed in the following table. The
``csr`` modport drives the signals marked csr.

.. list-table:: Signals of dl_mon_if
   :header-rows: 1
   :widths: 20 10 14 56

   * - Signal
     - Driver
     - Width
     - Description
   * - ``state``
     - mon
     - ``acq_e``
     - Acquisition state
   * - ``status``
     - mon
     - 32
     - ERR_STATUS
   * - ``nv``, ``nv_valid``
     - mon
     - 16, 1
     - ``ctl.nv`` and whether it holds an estimate
   * - ``sig``, ``noise``
     - mon
     - 2 x 32 each
     - SIG and NOISE, index 0 for X
   * - ``est_count``
     - mon
     - 16
     - EST_COUNT
   * - ``count``
     - mon
     - 14 x 16
     - Counters, low half first: 0 to 7 in 0x120 to 0x12C, 8 to 11 in 0x118
       and 0x11C, 12 and 13 in 0x148
   * - ``status_clear``
     - csr
     - 32
     - One-cycle W1C mask
   * - ``irq_mask``
     - csr
     - 32
     - IRQ_MASK
   * - ``count_clear``
     - csr
     - 1
     - One-cycle CNT_CLEAR
   * - ``snap_done``, ``load_done``, ``snap_cancel``, ``load_cancel``,
       ``commit_done``
     - csr
     - 1 each
     - One-cycle events for ERR_STATUS
   * - ``form_step``, ``start_seq``, ``start_cnt``
     - csr
     - 1, 16, 2
     - Copies of the ``form`` gearbox start, for the sample-domain requests
       of dl_mon

Clock Gating
------------

The configuration, pilot and tap banks load only on an APB write or a
commit, so their clocks are gated. The gated banks are listed in the
following table.

.. list-table:: Gated banks of dl_csr
   :header-rows: 1
   :widths: 22 38 40

   * - Module
     - Bank
     - Gate enable
   * - dl_csr_shadow
     - Shadow configuration
     - Write to a configuration register
   * - dl_csr_commit
     - Committed configuration (``cfg``)
     - Commit applied, or the datapath reset held
   * - dl_csr_pilot
     - Pilot bank 0, pilot bank 1 (one gate each)
     - Write to that bank
   * - dl_csr_tap
     - Snapshot (SNAP_TAP words and SNAP_SEQ)
     - ``snap_done``
   * - dl_csr_tap
     - LOAD_TAP words
     - Write to a LOAD_TAP word

Each gate is a dl_clkgate instance, as described for the equalizer (Equalizer, Clock gating). A bank with a reset has its gate enabled while its reset is asserted, so the synchronous reset still reaches it. The control registers, the request flags and the target search run on
``clk``.
