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
