..
   =============================================================================
   interface.rst : ports, stream formats and registers of dl_top
   =============================================================================

Interface
=========

Ports
-----

dl_top has flat ports. Widths follow from the build sizes (full build values
in parentheses). The following table lists them.

.. list-table:: Ports of dl_top
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, nominally 360 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axis_tvalid``
     - in
     - 1
     - Input block valid. There is no ready: a block is accepted in every
       cycle in which ``s_axis_tvalid`` is high and the datapath is out of
       reset
   * - ``s_axis_tdata``
     - in
     - ``32*LANES`` (2048)
     - Input block
   * - ``m_axis_tvalid``
     - out
     - 1
     - Output beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - Output beat ready (FEC backpressure)
   * - ``m_axis_tdata``
     - out
     - ``60*SYMBOLS`` (1920)
     - Output beat, ``SYMBOLS`` slots of 60 bits
   * - ``m_axis_tkeep``
     - out
     - ``SYMBOLS`` (32)
     - One bit per slot
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a superframe
   * - ``m_axis_tuser``
     - out
     - 4
     - Beat flags
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - APB4 ready
   * - ``pslverr``
     - out
     - 1
     - APB4 error
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high

Input Block Format
------------------

An input block holds ``LANES`` consecutive complex samples of each
polarization. Lane 0 is the earliest sample. Lane ``l`` occupies bits
``[32*l +: 32]`` of ``s_axis_tdata``, with the fields of the following table.
Each field is an 8-bit two's complement value.

.. list-table:: Fields of input lane l
   :header-rows: 1

   * - Bits within the lane
     - Field
   * - ``[7:0]``
     - X polarization, I
   * - ``[15:8]``
     - X polarization, Q
   * - ``[23:16]``
     - Y polarization, I
   * - ``[31:24]``
     - Y polarization, Q

The input must run at two to two and a half samples per symbol. At exactly two
samples per symbol, with the sample clock slower than twice the symbol rate by
a fraction ``delta``, the duty of ``s_axis_tvalid`` must stay below
``1/(1+delta)``. Otherwise the elastic buffer overflows and reports slips.

.. include:: include/output_format.rst

.. include:: include/register_map.rst

Resets
------

``rst_n`` is synchronous and active low. It resets every register of the block,
including the configuration, the pilot memory and the counters.

``CTRL.DP_RESET`` is a level bit. While it is set the datapath of both domains
is held in reset, and the registers, the pilot memory, the counters and APB
access are kept. While either reset is active input blocks are discarded and
the elastic buffer is empty. ``rst_n`` empties the output FIFO. Under
``DP_RESET`` the FIFO and the output port keep running, deliver the beats
already queued and then close the open superframe as specified for dl_demap.

The datapath leaves either reset with the shadow registers active in every
unit. A pending commit is therefore applied, together with its pilot bank
selection, and no unit keeps an older setting. Pending snapshots and tap loads
are cancelled and flagged. The block sequence number restarts at zero. Under
``DP_RESET`` the output port completes a presented beat and closes an open
superframe as specified for dl_demap, so a presented beat is never withdrawn.

No port accepts a transfer while the logic behind it is in reset. The APB port
holds ``pready`` low while ``rst_n`` is low. The sample port has no ready and
discards input while the datapath is in reset.

Commits, tap snapshots, tap loads and gearbox shifts take effect at a named
block as given in the overview (Named-Block Actions). The target of a commit
is given in the register block section (Shadow Commit).

.. include:: include/requests.rst
