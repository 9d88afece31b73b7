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
The port delays are given against the clock pin of one flop on the ungated
clock net of the design (``-reference_pin``), so after CTS the launch of an
input and the capture of an output carry the same insertion delay as the
flops of the unit, at each corner. The constraints are given in the following
table.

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
     - 555 ps maximum, 30 ps minimum, after the clock at the reference pin
   * - Output delay
     - 555 ps maximum, 0 ps minimum, before the clock at the reference pin
   * - Input drive and output load
     - ``BUFx2_ASAP7_75t_R`` and 2 fF
   * - Exceptions
     - None

The minimum input delay is the clock-to-output of an x1 flop at BC (32 ps
into one pin). An input that loads a gated bank also sees the delay of the
clock gate beyond the reference pin, so CTS adds hold buffers on such inputs,
and the flow may use up to 40 % of the instance count for them. The first
three dl_csr runs of section Layout were made with the earlier constraints,
which gave 140 ps minimum input delay against the ideal clock and left the
insertion delay out of the launch, and the fourth and fifth with the present ones. The resets and the
block steps are timed like any other net because the flow buffers them in
placement. The synthesis-only flow (``make synth-<unit>``) times before
placement and excludes them instead.

Synthesis
---------

Every unit is synthesized on its own by the flow's synthesis step and timed
with OpenSTA at the slow corner before placement, with an ideal clock and no
wire delay. The resets and the block steps are excluded there because they
are buffered only in placement. The runs are made one at a time, and every
process of a run is limited to 12 GB of address space. The wall time and the
peak memory of each run close its log (``flow.log`` in the reports folder),
and the peak memory is the larger of the timer's figure and the sampled sum
over the run's process tree. In the reduced build the main submodules of each
unit are kept whole, so that the area of each can be read from the
statistics. Everything else is flattened into its parent.

The results are given in one table per build. A row is of the RTL of this
release unless its target names an earlier RTL, and a unit or structure
without a figure has a row that says so.

Reduced Build
~~~~~~~~~~~~~

The units of the reduced build are given in the following table.

.. list-table:: Unit synthesis, reduced build
   :header-rows: 1
   :widths: 12 10 10 10 11 10 37

   * - Unit
     - Cells
     - Worst slack
     - Failing endpoints
     - Wall time
     - Peak memory
     - Target
   * - dl_csr
     - 22,117
     - +1,077 ps
     - 0
     - 30 s
     - 261 MB
     - ``make synth-csr SYN_BUILD=reduced``, RTL 335e33a
   * - dl_csr
     - 22,315
     - +1,103.2 ps
     - 0
     - 34 s
     - 261 MB
     - ``make synth-csr SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400``,
       RTL daf9c6c
   * - dl_mon
     - 26,909
     - +627 ps
     - 0
     - 3 min 19 s
     - 343 MB
     - ``make synth-mon SYN_BUILD=reduced``, RTL before the settled-frequency
       hold and the output release (0ff099e)
   * - dl_mon
     - 26,930
     - +539 ps
     - 0
     - 1 min 14 s
     - 342 MB
     - ``make synth-mon SYN_BUILD=reduced``, RTL fd435a1
   * - dl_mon
     - 44,964
     - +476 ps
     - 0
     - 2 min 5 s
     - 446 MB
     - ``make synth-mon SYN_BUILD=reduced SYN_MEM_GB=8``, RTL 04e9b6d (with
       dl_mon_sep)
   * - dl_mon
     - 44,461
     - +487.1 ps
     - 0
     - 2 min 26 s
     - 446 MB
     - ``make synth-mon SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400``,
       RTL daf9c6c
   * - dl_mon
     - 45,089
     - +480.1 ps
     - 0
     - 2 min 27 s
     - 431 MB
     - ``make synth-mon SYN_BUILD=reduced SYN_MEM_GB=10``, RTL dfed44c
   * - dl_ted
     - 48,611
     - +1,444 ps
     - 0
     - 2 min 7 s
     - 417 MB
     - ``make synth-ted SYN_BUILD=reduced``, RTL 335e33a
   * - dl_ted
     - 48,185
     - +1,443.9 ps
     - 0
     - 2 min 26 s
     - 414 MB
     - ``make synth-ted SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400``,
       RTL daf9c6c
   * - dl_frame
     - 60,311
     - +799 ps
     - 0
     - 3 min 9 s
     - 419 MB
     - ``make synth SYN_BUILD=reduced``, RTL before the settled-header
       release (82188a2)
   * - dl_frame
     - 60,061
     - +814 ps
     - 0
     - 1 min 59 s
     - 508 MB
     - ``make synth-frame SYN_BUILD=reduced``, RTL fd435a1
   * - dl_frame
     - 60,061
     - +813.6 ps
     - 0
     - 2 min 18 s
     - 505 MB
     - ``make synth-frame SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400``,
       RTL daf9c6c
   * - dl_demap
     - 79,372
     - +1,608 ps
     - 0
     - 4 min 5 s
     - 667 MB
     - ``make synth SYN_BUILD=reduced``
   * - dl_demap
     - 78,817
     - +1,573.3 ps
     - 0
     - 3 min 30 s
     - 784 MB
     - ``make synth-demap SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400``,
       RTL daf9c6c
   * - dl_err
     - 86,715
     - +1,085 ps
     - 0
     - 5 min 5 s
     - 512 MB
     - ``make synth SYN_BUILD=reduced``, RTL before the error mode of each
       symbol
   * - dl_err
     - 87,246
     - +1,147 ps
     - 0
     - 4 min 25 s
     - 720 MB
     - ``make synth-err SYN_BUILD=reduced SYN_MEM_GB=8``
   * - dl_err
     - 87,249
     - +1,119.9 ps
     - 0
     - 5 min 41 s
     - 716 MB
     - ``make synth-err SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400``,
       RTL daf9c6c
   * - dl_interp
     - 183,374
     - +546 ps
     - 0
     - 17 min 1 s
     - 1,272 MB
     - ``make synth-interp SYN_BUILD=reduced``, RTL of the cubic Farrow
       kernel
   * - dl_interp
     - 274,996
     - +478 ps
     - 0
     - 27 min 46 s
     - 2,328 MB
     - ``make synth-interp SYN_BUILD=reduced SYN_LIMIT=5400``, RTL of the
       six-tap kernel, 323084c
   * - dl_interp
     - 274,996
     - +477.8 ps
     - 0
     - 16 min 56 s
     - 2,348 MB
     - ``make synth-interp SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400``,
       RTL daf9c6c
   * - dl_foe
     - 190,707
     - +843 ps
     - 0
     - not recorded
     - not recorded
     - ``make synth-foe SYN_BUILD=reduced``, earlier RTL without clock gates
       and header averaging, no kept submodules
   * - dl_foe
     - 200,482
     - +825 ps
     - 0
     - 9 min 56 s
     - 1,129 MB
     - ``make synth-foe SYN_BUILD=reduced``, RTL fd435a1, kept submodules
   * - dl_foe
     - 201,611
     - +824.6 ps
     - 0
     - 11 min 17 s
     - 1,128 MB
     - ``make synth-foe SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400``,
       RTL daf9c6c
   * - dl_foe
     - 203,541
     - +896.8 ps
     - 0
     - 9 min 37 s
     - 1,147 MB
     - ``make synth-foe SYN_BUILD=reduced SYN_MEM_GB=6 SYN_LIMIT=2400``, RTL
       dfed44c (two-window settled tag)
   * - dl_ingress
     - 234,089
     - +1,062 ps
     - 0
     - 16 min 13 s
     - 1,152 MB
     - ``make synth SYN_BUILD=reduced``, RTL before the DC restart (b2bfb8a)
   * - dl_ingress
     - 235,144
     - +1,184 ps
     - 0
     - 13 min 15 s
     - 1,370 MB
     - ``make synth-ingress SYN_BUILD=reduced``, RTL fd435a1
   * - dl_ingress
     - 235,144
     - +1,184.3 ps
     - 0
     - 14 min 26 s
     - 1,366 MB
     - ``make synth-ingress SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400``,
       RTL daf9c6c
   * - dl_ingress
     - 237,471
     - +1,113.6 ps
     - 0
     - 29 min 39 s
     - 1,391 MB
     - ``make synth-ingress SYN_BUILD=reduced SYN_MEM_GB=10``, RTL dfed44c
   * - dl_mimo
     - 361,408
     - +1,011 ps
     - 0
     - 30 min 26 s
     - 1,432 MB
     - ``make synth-mimo SYN_BUILD=reduced``, RTL before the header averaging
   * - dl_mimo
     - 361,408
     - +1,011 ps
     - 0
     - 19 min 30 s
     - 1,984 MB
     - ``make synth-mimo SYN_BUILD=reduced SYN_LIMIT=5400``, RTL at d1e5963
   * - dl_mimo
     - 356,135
     - +1,044.4 ps
     - 0
     - 22 min 26 s
     - 2,016 MB
     - ``make synth-mimo SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400``,
       RTL daf9c6c
   * - dl_grad
     - 445,257
     - +763 ps
     - 0
     - 47 min 19 s
     - 2,351 MB
     - ``make synth-grad SYN_BUILD=reduced``, RTL before dl_grad_corr and
       the header averaging
   * - dl_grad
     - 443,490
     - +785 ps
     - 0
     - 25 min 57 s
     - 2,999 MB
     - ``make synth-grad SYN_BUILD=reduced SYN_LIMIT=5400``, RTL at d1e5963
       (with dl_grad_corr and the header averaging)
   * - dl_grad
     - 479,053
     - +767 ps
     - 0
     - 37 min 16 s
     - 3,532 MB
     - ``make synth-grad SYN_BUILD=reduced SYN_LIMIT=5400 SYN_MEM_GB=8``,
       RTL 04e9b6d (with dl_grad_kick)
   * - dl_grad
     - 479,053
     - +767.1 ps
     - 0
     - 38 min 17 s
     - 3,521 MB
     - ``make synth-grad SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400``,
       RTL daf9c6c
   * - dl_grad
     - stopped at its limit in ABC
     -
     -
     - 60 min 1 s
     - 3,591 MB
     - ``make synth-grad SYN_BUILD=reduced SYN_MEM_GB=10``, RTL dfed44c
       (default limit of 3,600 s)
   * - dl_grad
     - 457,871
     - +729.6 ps
     - 0
     - 36 min 25 s
     - 3,519 MB
     - ``make synth-grad SYN_BUILD=reduced SYN_MEM_GB=9 SYN_LIMIT=9000``,
       RTL 57e16cb
   * - dl_cpr
     - 1,064,206
     - +897 ps
     - 0
     - parts 25 min, link not recorded
     - 4,151 MB (timing)
     - ``SYN_REUSE_PARTS=1 make synth-cpr-parts SYN_BUILD=reduced``, bottom
       up from its parts (see below)
   * - dl_cpr
     - 1,064,272
     - +942.5 ps
     - 0
     - 17 min 10 s, parts and link
     - 4,146 MB (timing)
     - ``make synth-cpr-parts SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400``,
       RTL daf9c6c

The earlier dl_mimo netlist and the first dl_grad netlist were made before the gradient stage of
dl_grad moved into dl_grad_corr and before the header averaging of the coarse
frequency estimate added three configuration bits. This was found by
elaborating the RTL of this release with the same configuration and comparing
it with the design that each run had read. The elaborated dl_mimo differs
only in its configuration port, 531 bits wide instead of 534, and in the
names of generated multiplexers. The run of RTL d1e5963 confirms this, with
the same cell count, worst slack and cell area (41,697 µm²) as the earlier
run. The cell area of the first dl_grad run is 53,587 µm².

The dl_grad run of RTL d1e5963 holds dl_grad_corr and the three
configuration bits, and its cell area is 53,409 µm². It took 26 minutes,
where an earlier run of this unit stopped at its limit of 70 minutes after
ABC.

The first dl_foe row is of a run without kept submodules, on the RTL before
the clock gates of every unit and before the header averaging added its three
configuration bits. That run also predates the dropped known-symbol mapping
at a change of P or M. The second row is of this release, with the
detectors, the sine and cosine tables and the derotators kept. Its cell area
is 24,204 µm², and no endpoint fails.

Stage 7 of dl_foe_da multiplies each 21-bit header product by its 7-bit
weight in the same cycle as the known-symbol turn and the mask, into a
28-bit term for each rail of the eight pairs. ``syn/foe/sta_paths.tcl``
times the paths into its 448 registers (``u_da/z_re_q``, ``u_da/z_im_q``)
from the timing step of ``make
synth-foe``, and that step was run again on the netlist of the row above to
write ``sta_paths.rpt`` and ``sta_paths.txt``. The worst of these paths has
+1,306 ps (1,464 ps of arrival against 2,770 ps required) over 28 cells,
from a registered weight (``u_da/weight2_q[45]``) through the Booth
multiplier and the turn select to ``u_da/z_re_q[55]``. The stage therefore
meets 360 MHz before placement with about 47 % of the period to spare.

The worst path of each unit is given in the following table.

.. list-table:: Worst paths, reduced build
   :header-rows: 1
   :widths: 14 86

   * - Unit
     - Path
   * - dl_csr
     - From the input ``paddr[4]`` through the address decode to the output
       ``pslverr``, 13 cells with 555 ps charged at each end
   * - dl_csr
     - From the input ``pstrb[1]`` through the access-cycle error to the
       output ``pslverr``, 1,118 ps of arrival with 555 ps charged at each
       end, +1,103.2 ps, RTL daf9c6c
   * - dl_mon
     - From the input ``err.e[1]`` through the error magnitudes and one group
       sum of the RDE error level to ``group_q[9]``, 34 cells with 555 ps
       charged at the input, RTL before 0ff099e
   * - dl_mon
     - The same path from ``err.e[7]``, 38 cells, +539 ps, RTL fd435a1
   * - dl_mon
     - The same path from ``err.e[9]`` to ``group_q[10]``, +476 ps, RTL
       04e9b6d
   * - dl_mon
     - The same path from ``err.e[9]`` to ``group_q[10]``, 2,282 ps of arrival
       with 555 ps charged at the input, +487.1 ps, RTL daf9c6c
   * - dl_mon
     - The same path from ``err.e[7]`` to ``group_q[10]``, 2,289 ps of arrival
       with 555 ps charged at the input, +480.1 ps, RTL dfed44c
   * - dl_ted
     - From ``u_detect/prod_im_t2[0][337]`` to ``u_detect/lane_t3[3][22]``
       in the timing detector
   * - dl_ted
     - The same path as on RTL 335e33a, 1,314 ps of arrival, +1,443.9 ps, RTL
       daf9c6c
   * - dl_frame
     - Ends in the slip decisions (``u_path/u_slip/tag_line``), RTL before
       82188a2
   * - dl_frame
     - From a registered input record of dl_frame_path
       (``u_path/in_rec_q[139]``) through the slip decisions to
       ``u_path/u_slip/tag_line[25]``, 39 cells, +814 ps, RTL fd435a1
   * - dl_frame
     - The same path as on RTL fd435a1, 1,955 ps of arrival, +813.6 ps, RTL
       daf9c6c
   * - dl_demap
     - Not recorded
   * - dl_demap
     - From ``u_llr/t3[487]`` to ``u_llr/prod4[897]`` in the LLR stage, 1,185
       ps of arrival, +1,573.3 ps, RTL daf9c6c
   * - dl_err
     - Not recorded
   * - dl_err
     - From the input ``cpr.r[56]``, charged 555 ps, to ``sq_im1[58]``, 1,649
       ps of arrival, +1,119.9 ps, RTL daf9c6c
   * - dl_interp
     - From the block count of the gearbox (``u_gbx/next_block[4]``) to the
       reject flag of its request logic (``u_gbx/u_req/eq_reject``), RTL of
       the cubic Farrow kernel
   * - dl_interp
     - From the block register of the request logic
       (``u_gbx/u_req/eq_block[2]``) through the gearbox block decode to the
       shift register of the request logic (``u_gbx/u_req/eq_shift[1]``),
       47 cells after the launching flop, 2,292 ps of arrival against 2,770 ps required, +478 ps,
       RTL of the six-tap kernel, 323084c
   * - dl_interp
     - The same path as on RTL 323084c, 2,292 ps of arrival, +477.8 ps, RTL
       daf9c6c
   * - dl_foe
     - From the input ``ctl.foe_run`` through the step sum of the loop filter
       of dl_foe_det to ``u_det/word_step_q[29]``, 31 cells with 555 ps
       charged at the input, +825 ps, RTL fd435a1. The earlier run has no
       recorded path.
   * - dl_foe
     - The same path as on RTL fd435a1, 1,934 ps of arrival, +824.6 ps, RTL
       daf9c6c. The worst path into the header weighting registers of dl_foe_da
       has +1,304.3 ps, from ``u_da/weight2_q[37]`` to ``u_da/z_re_q[83]``.
   * - dl_foe
     - The same path to ``u_det/word_step_q[27]``, 1,861 ps of arrival,
       +896.8 ps, RTL dfed44c
   * - dl_ingress
     - From the input ``form.start_seq[9]`` to the distance register of the
       superframe zone logic (``u_sf/distance_q[11]``), 25 cells with 555 ps
       charged at the input, +1,184 ps, RTL fd435a1. The earlier run has no
       recorded path.
   * - dl_ingress
     - The same path as on RTL fd435a1, +1,184.3 ps, RTL daf9c6c
   * - dl_ingress
     - From the input ``form.start_seq[2]`` to ``u_sf/distance_q[13]``, 1,645
       ps of arrival with 555 ps charged at the input, +1,113.6 ps, RTL
       dfed44c
   * - dl_mimo
     - From a registered sample operand (``smp_op[735]``) through the
       multiply-add of one group of four products to the group register
       (``part_k1[159]``), RTL at d1e5963
   * - dl_mimo
     - From the registered tap mask (``tap_used_op[2]``) through the operand
       select and the multiply-add of one group to the group register
       ``part_k3[390]``, 1,725 ps of arrival, +1,044.4 ps, RTL daf9c6c
   * - dl_grad
     - From the read port of a ``fakeregfile_64x64`` macro of the delay line,
       218 ps from clock to data, to a product sum of dl_grad_corr
       (``u_corr.g_out[0].g_in[0].g_tap[3].sum_k1[18]``), RTL at d1e5963
   * - dl_grad
     - The same kind of path, from the read port of a ``fakeregfile_64x64``
       macro (``u_line.g_macro.g_column[6].g_64x64.u_macro``) to
       ``u_corr.g_out[0].g_in[1].g_tap[5].sum_k1[18]``, 2,001 ps of arrival,
       +767 ps, RTL 04e9b6d
   * - dl_grad
     - The same path as on RTL 04e9b6d, from the read port of
       ``u_line.g_macro.g_column[6].g_64x64.u_macro`` to
       ``u_corr.g_out[0].g_in[1].g_tap[5].sum_k1[18]``, 2,001 ps of arrival,
       +767.1 ps, RTL daf9c6c
   * - dl_grad
     - No path, the run of RTL dfed44c stopped at its limit
   * - dl_cpr
     - From a flop of the glue to a window-sum group, linked bottom up (see
       below)
   * - dl_cpr
     - From a flop of the glue to the running sum of the first window-sum group
       of Y (``u_bps.u_slide.g_pol[1].g_group[0].u_group/sum[526]``), 1,813 ps
       of arrival, +942.5 ps, RTL daf9c6c

The singularity rebuild path of dl_grad is timed through the pins of the kept
``u_sing`` by ``syn/grad/sta_paths.tcl``, which ``make synth-grad`` runs after
the unit timing. Its figures are given in the following table.

.. list-table:: dl_grad singularity rebuild path, reduced build, RTL at d1e5963 (``make synth-grad SYN_BUILD=reduced``)
   :header-rows: 1
   :widths: 34 12 10 44

   * - Path
     - Slack
     - Cells
     - Start and end
   * - Accumulators through the tap rounding, the mirror select and the
       negation into the accumulators
     - +1,702 ps
     - 20
     - ``acc[38]`` to ``acc[1387]``
   * - Rebuild decision (``u_sing/due``) to the accumulator select
     - +2,194 ps
     - 11
     - ``u_sing/due`` to ``acc[862]``

On RTL 04e9b6d, with dl_grad_kick, the path from the accumulators back into
the accumulators has +1,540 ps over 24 levels (``acc[277]`` to
``acc[1340]``), and the path from ``u_sing/due`` has +2,124 ps over 12 levels
(``u_sing/due`` to ``acc[325]``). The cell area of that run is 57,408 µm²,
and dl_mon with dl_mon_sep has 5,717 µm².

The reduced build selects over 8 tap positions. The full build selects over
24, and the path has not been timed at that size.

dl_cpr is built bottom up (section Whole-Block Timing), because three
whole-unit runs stopped, the last two in or before technology mapping at
their limits. Its parts are the repeated modules of the unit and its
fourth-power window. The window sums of the blind phase search are split
into one dl_cpr_slide_group per group of eight test phases and polarization,
and the distance stages into one dl_cpr_bps_lane per symbol, because ABC did
not map the window sums of all 256 channels as one module within 50 minutes
or 12 GB. ``make synth-cpr-parts`` synthesizes each part once as a design of
its own and links it for every instance. Everything else in dl_cpr,
dl_cpr_bps and dl_cpr_slide is the glue. The part runs are given in the
following table. Every part alone is timed with the unit constraints, so each
of its inputs and outputs is charged 555 ps.

.. list-table:: dl_cpr parts, reduced build (``make synth-cpr-parts SYN_BUILD=reduced``)
   :header-rows: 1
   :widths: 22 12 12 14 14 14 12

   * - Part
     - Instances
     - Cells
     - Worst slack alone
     - Failing endpoints
     - Wall time
     - Peak memory
   * - dl_cpr_window
     - 1
     - 97,890
     - +819 ps
     - 0
     - 11 min 21 s
     - 501 MB
   * - dl_cpr_slide_group
     - 8
     - 81,247
     - +1,239 ps
     - 0
     - 6 min 9 s
     - 442 MB
   * - dl_cpr_bps_lane
     - 8
     - 20,657
     - +1,167 ps
     - 0
     - 3 min 25 s
     - 574 MB
   * - dl_cpr_min
     - 1
     - 25,480
     - +1,381 ps
     - 0
     - 2 min 0 s
     - 358 MB
   * - dl_cpr_unwrap
     - 1
     - 867
     - +1,887 ps
     - 0
     - 14 s
     - 206 MB
   * - dl_cordic_vec
     - 8
     - 7,787
     - +1,420 ps
     - 0
     - 1 min 11 s
     - 246 MB
   * - dl_sincos
     - 8
     - 1,021
     - +1,957 ps
     - 0
     - 16 s
     - 205 MB
   * - dl_derotate
     - 8
     - 3,683
     - +877 ps
     - 0
     - 39 s
     - 220 MB

The glue holds 24,809 cells, and the 43 part instances bring the linked
dl_cpr to the 1,064,206 cells of its row in the reduced table. Its worst path
runs from a flop of the glue through the segment cut decision into the
running sum of the first window-sum group of X
(``u_bps.u_slide.g_pol[0].g_group[0].u_group/sum[526]``). The worst path
between two parts has +2,294 ps. The step that times each path from an input
to an output of one part found none. A walk of the eight part netlists from
every data input, run by hand outside the flow with flops, latches and clock
gates ending a path, found none either.

On RTL daf9c6c (``make synth-cpr-parts SYN_BUILD=reduced SYN_MEM_GB=10
SYN_LIMIT=5400``) every part repeated the cell count and the worst slack
alone of the table to within 0.5 ps. The glue holds 24,875 cells and the
linked dl_cpr 1,064,272. Its worst path runs from a flop of the glue into
``u_bps.u_slide.g_pol[1].g_group[0].u_group/sum[526]`` (+942.5 ps), the
worst path between two parts has +2,293.9 ps, and no path runs from an input
to an output of one part. The part runs took 12 min 29 s together, and the
glue synthesis and the flat timing 4 min 41 s with a peak of 4,146 MB.

The area of each unit over 50,000 cells is broken down by submodule in the
following tables. The first row of each table is the unit's own logic outside
the kept submodules. The cells of dl_interp with the cubic Farrow kernel are
546 of its own logic, 156,591 in the Farrow interpolator (``u_farrow``),
22,446 in the gearbox (``u_gbx``) outside its pair select (2,936) and request
logic (855). With the six-tap kernel (RTL 323084c) they are 546, 248,282 in
``u_farrow``, 22,405 in ``u_gbx``, 2,936 and 827, and the cell area is
34,206 µm², of which 30,862 µm² is in ``u_farrow``.

.. list-table:: dl_demap cells by submodule, reduced build (``make synth SYN_BUILD=reduced``)
   :header-rows: 1
   :widths: 60 20 20

   * - Submodule
     - Cells
     - Share
   * - own logic of dl_demap
     - 386
     - 0.5 %
   * - ``u_llr`` (dl_demap_llr)
     - 48,753
     - 61 %
   * - ``u_fifo`` (dl_demap_fifo)
     - 21,980
     - 28 %
   * - ``u_pack`` (dl_demap_pack)
     - 8,253
     - 10 %

.. list-table:: dl_err cells by submodule, reduced build (``make synth SYN_BUILD=reduced``)
   :header-rows: 1
   :widths: 60 20 20

   * - Submodule
     - Cells
     - Share
   * - own logic of dl_err
     - 83,401
     - 96 %
   * - dl_err_trig, 8 instances
     - 3,314
     - 4 %

.. list-table:: dl_foe cells by submodule, reduced build, RTL fd435a1 (``make synth-foe SYN_BUILD=reduced``)
   :header-rows: 1
   :widths: 60 20 20

   * - Submodule
     - Cells
     - Share
   * - own logic of dl_foe
     - 3,580
     - 2 %
   * - ``u_det`` (dl_foe_det)
     - 91,713
     - 46 %
   * - ``u_da`` (dl_foe_da)
     - 54,306
     - 27 %
   * - dl_derotate, 8 instances
     - 30,680
     - 15 %
   * - ``u_ksb`` (dl_foe_ksb)
     - 14,911
     - 7 %
   * - dl_sincos, 4 instances
     - 5,292
     - 3 %

.. list-table:: dl_frame cells by submodule, reduced build, RTL fd435a1 (``make synth-frame SYN_BUILD=reduced``)
   :header-rows: 1
   :widths: 60 20 20

   * - Submodule
     - Cells
     - Share
   * - own logic of dl_frame
     - 802
     - 1 %
   * - ``u_search`` (dl_frame_search)
     - 26,474
     - 44 %
   * - ``u_path`` (dl_frame_path)
     - 16,031
     - 27 %
   * - ``u_path.u_slip`` (dl_frame_slip)
     - 8,818
     - 15 %
   * - ``u_ctl`` (dl_frame_ctl)
     - 3,554
     - 6 %
   * - dl_frame_delay, 2 instances
     - 2,629
     - 4 %
   * - ``u_path.u_vote`` (dl_frame_vote)
     - 1,753
     - 3 %

.. list-table:: dl_grad cells by submodule, reduced build, RTL at d1e5963 (``make synth-grad SYN_BUILD=reduced``)
   :header-rows: 1
   :widths: 60 20 20

   * - Submodule
     - Cells
     - Share
   * - own logic of dl_grad, with dl_grad_corr
     - 361,216
     - 81 %
   * - ``u_cent`` (dl_grad_cent)
     - 51,399
     - 12 %
   * - ``u_sing`` (dl_grad_sing)
     - 28,155
     - 6 %
   * - ``u_window`` (dl_mimo_window)
     - 2,188
     - 0.5 %
   * - ``u_sched`` (dl_grad_sched)
     - 532
     - 0.1 %

.. list-table:: dl_ingress cells by submodule, reduced build, RTL fd435a1 (``make synth-ingress SYN_BUILD=reduced``)
   :header-rows: 1
   :widths: 60 20 20

   * - Submodule
     - Cells
     - Share
   * - own logic of dl_ingress
     - 1,906
     - 0.8 %
   * - ``u_skew`` (dl_ingress_skew)
     - 99,925
     - 42 %
   * - ``u_iq`` (dl_ingress_iq)
     - 71,314
     - 30 %
   * - ``u_agc`` (dl_ingress_agc)
     - 50,373
     - 21 %
   * - ``u_dc`` (dl_ingress_dc)
     - 10,080
     - 4 %
   * - ``u_sf`` (dl_ingress_sf)
     - 1,546
     - 0.7 %

.. list-table:: dl_mimo cells by submodule, reduced build, RTL at d1e5963 (``make synth-mimo SYN_BUILD=reduced``)
   :header-rows: 1
   :widths: 60 20 20

   * - Submodule
     - Cells
     - Share
   * - own logic of dl_mimo
     - 343,788
     - 95 %
   * - dl_mimo_tree, 24 instances (``u_tree_k1`` to ``u_tree_k3``)
     - 15,432
     - 4 %
   * - ``u_window`` (dl_mimo_window)
     - 2,188
     - 1 %

dl_err holds eight dl_err_trig instances and no other submodule, so its own
logic, the error terms of every lane, is 96 % of the unit. The area of the
ingress chain is in the skew filter, the IQ correction and the AGC, each of
which works on every sample lane. The own logic of dl_mimo holds the operand
registers and the group multiply-adds of the three real products of every
tap, filter and symbol, and the kept trees only add the group sums.

Slice Build
~~~~~~~~~~~

The slice build (``SYN_BUILD=slice``) holds 16 lanes with the 24 taps and the
word lengths of the full build. It is the smallest build that holds the full
tap count, and its units are given in the following table.

.. list-table:: Unit synthesis, slice build
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Result
     - Target
   * - dl_csr
     - not run
     - ``make synth-csr SYN_BUILD=slice``
   * - dl_mon
     - not run
     - ``make synth-mon SYN_BUILD=slice``
   * - dl_ted
     - not run
     - ``make synth-ted SYN_BUILD=slice``
   * - dl_frame
     - not run
     - ``make synth-frame SYN_BUILD=slice``
   * - dl_demap
     - not run
     - ``make synth-demap SYN_BUILD=slice``
   * - dl_err
     - not run
     - ``make synth-err SYN_BUILD=slice``
   * - dl_interp
     - not run
     - ``make synth-interp SYN_BUILD=slice``
   * - dl_foe
     - not run
     - ``make synth-foe SYN_BUILD=slice``
   * - dl_ingress
     - not run
     - ``make synth-ingress SYN_BUILD=slice``
   * - dl_mimo
     - not run
     - ``make synth-mimo SYN_BUILD=slice``
   * - dl_grad
     - not run
     - ``make synth-grad SYN_BUILD=slice``
   * - dl_cpr
     - not run
     - ``make synth-cpr SYN_BUILD=slice``

No unit has been synthesized in the slice build, so no unit has a figure at
24 taps.

Full Build
~~~~~~~~~~

The full build is too large to synthesize whole on the build host, so every
structure that spans the lanes is synthesized and timed on its own at full
size, with ``make synth-<module> SYN_BUILD=full``. Each has its own
configuration in ``syn`` and is timed with the unit constraints, so every
input is charged 555 ps. The structures and the whole units are given in the
following table.

.. list-table:: Synthesis, full build
   :header-rows: 1
   :widths: 16 28 11 11 10 10 14

   * - Target
     - Design
     - Cells
     - Worst slack
     - Failing endpoints
     - Wall time
     - Peak memory
   * - ``synth-frame_slip``
     - Frame slip decisions, 32 lanes
     - 36,726
     - -209 ps
     - 627
     - 5 min 23 s
     - 738 MB
   * - ``synth-cpr_min``
     - BPS minimum search, 32 symbols
     - stopped at the 10 min limit in coarse synthesis
     - none
     - none
     - 10 min
     - 0.4 GB seen
   * - ``synth-cpr_unwrap``
     - Phase unwrap, 32 symbols
     - 6,305
     - +1,702 ps
     - 0
     - 40 s
     - 205 MB
   * - ``synth-grad_tree``
     - Gradient adder tree over 8 groups of 4 positions
     - 1,236
     - +1,398 ps
     - 0
     - 15 s
     - 171 MB
   * - ``synth-demap_pack``
     - Demap packing, 32 slots
     - 90,172
     - +1,801 ps
     - 0
     - 2 min 1 s
     - 362 MB
   * - ``synth-cpr_slide``
     - BPS window sums, 32 symbols
     - not run
     - none
     - none
     - none
     - none
   * - ``synth-frame_search``
     - Frame search, 32 lanes
     - stopped in technology mapping
     - none
     - none
     - 7 min 46 s
     - 0.95 GB seen
   * - ``synth-interp_gbx``
     - Gearbox and elastic buffer, 66 lanes
     - not run
     - none
     - none
     - none
     - none
   * - ``synth-frame``
     - dl_frame, RTL before the slip decisions were restructured
     - 414,170
     - -4,346 ps
     - 672
     - 34 min
     - not recorded
   * - ``synth-<unit>``
     - Every other unit whole
     - not run
     - none
     - none
     - none
     - none

Since their runs, dl_frame_slip has changed only in a comment, and
dl_mimo_tree now gives its tree shape as closed-form constants with the same
stages. The figures of the four structures that were timed therefore stand
for this RTL.

dl_cpr_min takes 2,048 sums of 17 bits per block at full size. Its run was
stopped at the time limit of 10 minutes while Yosys was still in its first
checks of coarse synthesis, at a resident size of about 0.4 GB (read from the
process list, because the limit also stopped the timer, which has since been
moved outside it). The first run of ``synth-cpr_slide`` stopped in
elaboration because its configuration did not read the dl_foe file list,
which holds the step delay that dl_cpr_slide uses. The configuration has been
corrected. The run of dl_frame_search was stopped in technology mapping after
7 minutes 46 seconds, at a resident size of 0.95 GB, to free the host, and
dl_interp_gbx was not reached. The gradient tree is timed alone. The four-position group sums that
feed it in dl_grad lie outside it and are timed only with dl_grad.

The worst path of dl_frame_slip starts at an input. In dl_frame these inputs
come straight from flops of dl_frame_path, whose clock-to-output in the
reduced dl_frame is 112 ps. OpenSTA on the same netlist with every input
charged 112 ps instead of 555 ps gives +234 ps, with no failing endpoint.
This figure comes from the netlist of ``make synth-frame_slip SYN_BUILD=full``
and a changed input delay, not from a synthesis of the whole dl_frame.

The run of the whole dl_frame at full size predates the restructured slip
decisions, and every one of its failing endpoints lay in dl_frame_slip. Its
worst path passed the pilot decisions of all 32 lanes in turn, about 140
cell levels and 7,116 ps. dl_frame_slip now finds the pilots of each output
with priority encoders and decides only those, in up to four slots in lane
order, while the last ``jump`` flag before each pilot is found in parallel.
At the least pilot period of 16 symbols a block holds at most two pilots of an
output. Four slots cover every lane of the reduced build, so its logic is
unchanged, and a checker assertion fails if a block ever holds more pilots
than slots. The whole dl_frame has not been synthesized again at full size
after the change, because the run takes about half an hour of the single
synthesis slot and the release was made first. So it is not yet shown in place
that the full dl_frame meets 360 MHz.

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

The earlier dl_interp run and the first dl_foe row of the reduced build
(section Synthesis) are of the changed multipliers, with cell areas of
22,400 µm² and 22,500 µm². The dl_foe run of RTL fd435a1 has 24,204 µm².
No run on the RTL before the changes reached these units, so no before
figure is given.

Whole-Block Timing
------------------

The reduced dl_top holds about 2.2 million cells and is too large to
synthesize flat. ``make synth-top`` builds it bottom up instead, and
``make synth-cpr-parts`` builds dl_cpr in the same way from its parts. The
glue of the design is synthesized with the parts as black boxes. For dl_top
the glue is the two reset flops, the two step replicators and the
interface wiring, and the parts are the unit netlists of ``make synth``. For
dl_cpr the glue is everything outside its parts, and the target first
synthesizes each part as a design of its own. OpenSTA links the glue
with the part netlists and times the whole design flat at the slow corner at
360 MHz. Only data pins are timed, as in the unit runs, so the resets and
steps are cut at the unit pins of dl_top and at the ports of dl_cpr. Every
path between two parts is timed in this way, and so is every path that enters
a part at an input and leaves it at an output without a flop. The path of
dl_csr from ``stat.demap_step`` to ``regs.commit_done`` is such a path, which
the unit run times only against the budgets of 555 ps at each end.

A part without a netlist is linked as a black box, and the target then fails
after its reports, so the paths into and out of that part are not timed.
``make synth-top SYN_BUILD=reduced`` needs the netlists of all twelve units of
one RTL in one work folder.

The glue of dl_top holds two reset flops with the same input. The datapath
reset flop drives the reset pins of the units, about 6,500 pins that are
buffered only in placement. The second flop resets the step replicators
alone, so the unbuffered datapath reset net reaches no data pin of the glue
and the step flops are timed like any other flop. Yosys merges flops with the
same input, so both reset flops and every step copy carry the ``keep``
attribute. The glue then holds 12 flops (the two reset flops, four
sample-step and six symbol-step copies) and four gates.

``make synth-top SYN_BUILD=reduced SYN_MEM_GB=10 SYN_LIMIT=5400`` on RTL
7eedbd5 linked the netlists of dl_mon, dl_ingress and dl_foe of RTL dfed44c
and those of eight units of RTL daf9c6c, whose RTL has not changed since.
dl_grad had no netlist of this release at the time, so the target linked it
as a black box and failed after its reports, and no path into or out of
dl_grad is timed. The run has not been repeated with the dl_grad netlist of
RTL 57e16cb (section Synthesis). Its figures are given in the following
table.

.. list-table:: Flat timing of the reduced dl_top, RTL 7eedbd5
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Cells (glue cells)
     - 2,478,147 without dl_grad (16)
   * - Worst slack, failing endpoints
     - +474.5 ps, 0
   * - Worst path
     - ``u_interp/u_gbx/u_req/eq_block[2]`` to
       ``u_interp/u_gbx/u_req/eq_shift[1]``, the worst path of the dl_interp run
   * - Worst path between units
     - +1,711.9 ps, ``u_interp/u_gbx/start_seq[0]`` to ``u_mon/ctl.smp_pend``
   * - Worst paths through a unit without a flop
     - +1,103.2 ps (dl_csr, ``pstrb[1]`` to ``pslverr``), +2,083.2 ps (dl_demap)
   * - Link and timing time, peak memory
     - 332 s, 8,176 MB (timing)

No flop of the glue is among the 200 worst endpoints, the last of which has
+847.7 ps, so the step flops meet 360 MHz with their own reset flop. No path
through a unit output that is not driven from a flop (KI-300) fails, but the
paths into and out of dl_grad are not timed. The step pins of the units are cut, so the chain from ``in.step``
of dl_demap is timed only from ``stat.demap_step`` onward.

Unit Outputs
~~~~~~~~~~~~

The budgets of 555 ps at each unit port compose only if every unit output
leaves a flop. ``make unit-outputs`` checks this on the RTL with
``syn/unit_outputs.ys``. Each unit is read with the RAM models and the latch
model of the clock gate, flattened with its arrays turned into flops, and
every output bit whose driver is not a flop is listed with the unit inputs
that reach it without a flop. The target fails if any unit has such an output
or cannot be read. On the RTL of this release (``make unit-outputs
SYN_BUILD=reduced``) it fails: seven of the twelve units have 24 such ports
with 900 bits, and dl_cpr, dl_err, dl_foe, dl_mimo and dl_ted have none. The
outputs are given in the following table.

.. list-table:: Unit outputs not driven from a flop, reduced build (``make unit-outputs``)
   :header-rows: 1
   :widths: 11 27 30 14 18

   * - Unit
     - Outputs (bits)
     - Inputs reaching them without a flop
     - Read by
     - Reason
   * - dl_csr
     - ``regs.commit_done``
     - ``stat.demap_step``, ``stat.demap_seq``
     - dl_mon
     - Same cycle as the target block in dl_demap
   * - dl_csr
     - ``regs.snap_done``, ``regs.load_done``
     - ``tap.snap_done``, ``tap.load_done``
     - dl_mon
     - Same cycle as the done flags of dl_grad
   * - dl_csr
     - ``regs.form_step``, ``regs.start_seq`` (16), ``regs.start_cnt`` (2)
     - ``form.step``, ``form.start_seq``, ``form.start_cnt``, wired through
     - dl_mon
     - Wires, the reader's timing is in dl_mon
   * - dl_csr
     - ``pready``, ``pslverr``
     - ``rst_n``, and for ``pslverr`` the APB inputs, ``form.rel_seq``,
       ``form.rel_valid`` and ``pilot.foe_bank``
     - dl_top ports
     - Low from the first reset cycle, access-cycle error
   * - dl_demap
     - ``stat.demap_step``, ``stat.demap_seq`` (16)
     - ``in.step``, ``in.sb``
     - dl_csr
     - Same cycle as the input step
   * - dl_demap
     - ``stat.fifo_drop``, ``m_axis_tvalid``
     - ``rst_n``, ``dp_rst_n``, ``in.step``
     - dl_mon, dl_top port
     - Same cycle as the offered beat, low from the first reset cycle
   * - dl_mon
     - ``ctl.nv`` (16), ``regs.nv`` (16)
     - none
     - dl_demap, dl_csr
     - Not reworked
   * - dl_frame
     - ``out.sb`` (130), ``out.ksb`` (32)
     - none
     - dl_demap
     - Not reworked
   * - dl_frame
     - ``stat.frame_cslip`` (2), ``stat.frame_lock``, ``stat.sf_valid``
     - none
     - dl_mon, dl_csr
     - Not reworked
   * - dl_grad
     - ``coef.load``, ``coef.tag`` (16), ``coef.taps`` (640)
     - none
     - dl_mimo
     - Not reworked
   * - dl_interp
     - ``rel_next``
     - none
     - step replicator of dl_top
     - Not reworked
   * - dl_ingress
     - ``stat.agc_settled``
     - none
     - dl_mon, dl_csr
     - Not reworked

``regs.status_clear`` and ``regs.count_clear`` of dl_csr are decided in the
APB setup phase and its wait cycles and leave flops in the access phase,
because APB holds the address, data and strobes into the access phase and
dl_csr adds no wait state after the first cycle out of reset. A CTRL write is
refused by the pend flags of its access cycle, which dl_csr_commit gives one
cycle ahead. The snap and load cancels are registered from the pend flags and
the datapath hold of the next cycle, and the lock level and the clamp flag of
dl_ted are registered beside the loop filter. Each of these ports carries the
same value on every cycle as the logic it replaces, and dl_csr_sva checks the
setup hold and every registered output of dl_csr against its access-phase
form.

The outputs of dl_csr and dl_demap left in the table cannot take a flop
without moving what the block shows by one cycle. A flop on
``regs.commit_done``, ``regs.snap_done``, ``regs.load_done`` or
``stat.fifo_drop`` would set its ERR_STATUS bit and raise the interrupt one
cycle later, and one on ``stat.demap_step`` would also clear STATUS.PEND one
cycle later. The sample step and start fields cross dl_csr as wires into the
sample-side commit of dl_mon, which would move by a cycle unless dl_mon took
them from the block wiring. ``pready`` and ``m_axis_tvalid`` are held low by
``rst_n`` from the first cycle of reset, and ``pslverr`` depends on
``pilot.foe_bank`` and the pend flags of the access cycle. The outputs of
dl_mon, dl_frame, dl_grad, dl_interp and dl_ingress have not been reworked
in this release, and ``coef.load`` and ``coef.tag`` of dl_grad were not
listed on the RTL at d1e5963.

The worst slack of a unit in section Synthesis does not bound a path that
leaves the unit through one of these outputs and ends in another unit. The
sending unit is timed with 555 ps before its input and after its output, and
the receiving unit with 555 ps before its input, so a path through an output
with inputs in its cone can hold about 1.4 periods of logic between its two
flops. The chain from ``in.step`` of dl_demap through ``stat.demap_step`` and
``regs.commit_done`` into the status register of dl_mon crosses three units
and can hold up to two periods. An output behind logic after a flop can use up
to 80 % of the period where its reader assumes 20 %. These paths are timed
only by ``make synth-top``. The synthesis constraints also cut every path from
a port matching ``*step``, which takes in ``stat.demap_step`` of dl_csr and
``regs.form_step`` of dl_mon although neither is a step replica.

Layout
------

``make pnr`` lays out the reduced build unit by unit with the stock flow,
from one configuration (``syn/pnr/config.mk``) and one constraint file
(``syn/pnr/constraints.sdc``). Each unit is laid out whole from its netlist of
``make synth``, so ``make pnr`` must follow it, and a unit whose netlist is
missing or older than any RTL file fails without a run. The twelve units hold
about 2.9 million cells after synthesis, so dl_top is not laid out whole and
its glue (the reset flops and the step replicators) is not laid out. The units
run one after another, smallest first, and ``make pnr UNIT=<unit>`` lays out
one of them. A run holds the same lock as the synthesis targets, uses one
thread per core, limits every process to 20 GB of address space and is
stopped after twelve hours. The wall time and the peak memory close
``pnr_run.log`` in the logs folder.

Every unit is judged on its latest layout database, timed at WC and BC on
the extracted parasitics, or on placement estimates for a run that stopped
before extraction. It passes only if the flow finished and the routed
database has every net routed, no route DRC violation, no negative setup or
hold slack and no slew or capacitance violation at either corner. ``make
pnr`` fails if any unit misses, and the verdicts are collected in
``summary.txt`` in the layout work folder.

The boundary pins set the die of dl_csr, which has 4,214 of them against
about 3,200 µm² of cells. The pins are placed two tracks apart, the
horizontal ones on M4 and the vertical ones on M5 and M7. Every run below
used a core margin of 4 µm and a placement density of 0.55, and the second
and third were floorplanned at 25 % utilization, which gives a die of 120 µm
and 6,812 pin slots. Before these runs the pins were one track apart on M4
and M5 at 35 % utilization, and detailed routing stopped in its first
iteration with 1,707 open violations. The present settings of dl_csr keep
25 % utilization, widen the die to 136 µm with a core margin of 12 µm and
spread the cells to a density of 0.45, and the fourth and fifth runs used them.

The dl_csr runs of this release are given in the following table. Each run
was made with ``make pnr UNIT=csr`` at four threads while the build host
carried other jobs at a load of 8 to 17 on eight cores. Run 5 was made in two
steps, ``make pnr UNIT=csr PNR_MEM_GB=13 PNR_TARGETS=grt`` (7 minutes 0
seconds, 1,055 MB) and ``make pnr UNIT=csr PNR_MEM_GB=13
'PNR_TARGETS=$(PNR_RESUME_ROUTE)'`` (40 minutes 59 seconds, 11,482 MB).

.. list-table:: dl_csr layout runs, reduced build (``make pnr UNIT=csr``)
   :header-rows: 1
   :widths: 14 26 60

   * - Run
     - Floorplan
     - Stage reached
   * - 1
     - 14 %, die 158 µm, 8,980 pin slots
     - Stopped in CTS. The longer clock tree left 2,190 endpoints with hold
       violations, and hold repair reached its limit of a fifth of the
       instance count after 5,666 buffers with -138 ps still open. The
       worst endpoints load the tap snapshot bank from the unit inputs.
   * - 2
     - 25 %, die 120 µm, 6,812 pin slots
     - Stopped in CTS on an error in the hook that raises the hold buffer
       limit, since corrected.
   * - 3
     - 25 %, die 120 µm, 6,812 pin slots
     - CTS repaired hold with 4,843 buffers (worst +0.04 ps). Global route
       took 12 minutes 20 seconds at 1.1 GB. Detailed routing reached 30 %
       of its first iteration with 1,487 open violations after 13 minutes,
       at 8.4 GB, and was stopped there, because the iteration would have
       ended at about 45 minutes and the later iterations could not finish
       in the time left for the run.
   * - 4
     - 25 %, die 136 µm, core margin 12 µm, density 0.45, present port
       constraints
     - CTS repaired hold with 98 buffers. Global route finished 18 minutes
       after the start at 1.0 GB. Detailed routing ended in its first
       iteration without a result.
   * - 5
     - As run 4, RTL 3bee085, 13 GB address-space limit
     - Finished. The figures of run 4 were repeated up to global route,
       which was reached after 7 minutes at 1.1 GB. Detailed routing left
       6,518 violations after its first iteration, 987, 592 and 7 after the
       next three and none after the fifth, in 39 minutes 27 seconds at
       11.5 GB.

The databases of the third and fourth runs after global route were timed
with ``make pnr-report UNIT=csr`` on placement parasitics, and the routed
database of the fifth run on its extracted parasitics. Their figures are
given in the following table.

.. list-table:: dl_csr layout figures, reduced build (``make pnr-report UNIT=csr``)
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Figure
     - Run 3, WC
     - Run 3, BC
     - Run 4, WC
     - Run 4, BC
     - Run 5, WC
     - Run 5, BC
   * - Stage timed
     - global route
     -
     - global route
     -
     - finish
     -
   * - Worst setup slack
     - +346 ps
     - +997 ps
     - +392 ps
     - +981 ps
     - +344.1 ps
     - +969.0 ps
   * - Total negative setup slack
     -
     -
     -
     -
     - 0
     -
   * - Worst hold slack
     - +0.1 ps
     - +0.3 ps
     - +24.8 ps
     - +1.7 ps
     - +51.3 ps
     - +14.4 ps
   * - Maximum slew and capacitance violations
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Total power
     - 2.28 mW
     - 3.67 mW
     - 2.18 mW
     - 3.51 mW
     - 2.16 mW
     - 3.37 mW
   * - Cells (without fill and tap cells)
     - 30,134
     -
     - 25,369
     -
     - 25,369
     -
   * - Cell area, utilization
     - 3,941 µm², 31 %
     -
     - 3,587 µm², 29 %
     -
     - 3,587 µm², 29 %
     -
   * - Route DRC violations, nets without wires
     -
     -
     -
     -
     - 0, 0
     -
   * - Wire length, vias
     -
     -
     -
     -
     - 254,077 µm, 262,646
     -
   * - Peak memory of the run, wall time
     - 8.8 GB (detailed routing), 47 minutes
     -
     - 10.2 GB (detailed routing), 29 minutes, ended without a result
     -
     - 11.5 GB (detailed routing), 48 minutes
     -

The total negative slack, the wire length and the via count of run 5 are
taken from ``6_finish.rpt`` and the detailed routing log of ``make pnr
UNIT=csr``, and the setup and hold violation counts there are 0.

The fourth run ended in the first iteration of detailed routing, at 80 % with
4,016 violations open and 10.2 GB, without an error message in its log, while
the host was short of memory. The fifth passed the same point with the same
count and memory and went on to finish, with a peak of 11.5 GB in detailed
routing, so 12 GB of address space per process is close to the need of this
unit.

Each clock gate of dl_csr drives one clock buffer after CTS, which fans out to
its bank. The widest gated banks are the two pilot banks of 768 flops each.
Their x1 gate cells show an output slew of 45 ps at WC and 18 ps at BC on
the placement parasitics of the third run, and no maximum slew or capacitance check fails in the
unit. This is the check of the gate drive in a layout. The wider gated banks
of other units, such as the equalizer tap banks, are in units that have not
been laid out.

dl_mon was laid out once with ``make pnr UNIT=mon PNR_MEM_GB=13`` on RTL
335e33a, with the default floorplan (35 % utilization, core margin 4 µm,
density 0.55) and four threads. CTS repaired hold at 98 endpoints with 106
buffers. Detailed routing left 4,346 violations after its first iteration,
332 and 151 after the next two and none after the fourth, in 22 minutes 33
seconds, and the run finished in 31 minutes 26 seconds with a peak of 9,292
MB. Its routed figures, on the extracted parasitics, are given in the
following table.

.. list-table:: dl_mon layout figures, reduced build (``make pnr-report UNIT=mon``)
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - WC
     - BC
   * - Worst setup slack
     - +427.5 ps
     - +1,379.6 ps
   * - Total negative setup slack
     - 0
     -
   * - Worst hold slack
     - +29.1 ps
     - +5.8 ps
   * - Maximum slew and capacitance violations
     - 0
     - 0
   * - Total power
     - 3.23 mW
     - 5.30 mW
   * - Cells (without fill and tap cells)
     - 27,436
     -
   * - Cell area, utilization
     - 3,744 µm², 37 %
     -
   * - Route DRC violations, nets without wires
     - 0, 0
     -
   * - Wire length, vias
     - 91,369 µm, 237,114
     -
   * - Peak memory of the run, wall time
     - 9.3 GB (detailed routing), 31 minutes
     -

The total negative slack, the wire length and the via count are taken from
``6_finish.rpt`` and the detailed routing log of ``make pnr UNIT=mon``, and
the setup and hold violation counts there are 0. The widest gated bank of
dl_mon is the step bank of dl_mon_snr, 688 flops behind one gate.

The dl_csr and dl_mon runs above were made on earlier RTL, and their routed
netlists match the RTL they were laid out from on every compared cycle of
``top_regs`` and ``top_smoke`` (section Netlist Check).

The layouts of this release were made from the ``make synth`` netlists of RTL
0270b7b, one ``make pnr UNIT=<unit>`` run per unit with eight threads unless
the target says otherwise. dl_foe was stopped after global route, and
dl_frame ran out of its 22 GB cap in the second iteration of detailed
routing, so both are timed on placement parasitics after global route, where
dl_frame also has four slew violations at each corner. A first run of
dl_mon and dl_frame side by side, with four threads and a 12 GB cap each, ran
out of memory in detailed routing after global route. The routed netlist of each passing unit was
replayed from X against ``top_smoke`` (``make gate UNIT=<unit>
GATE_TEST=smoke``), and in both replays every output was known from the first
cycle after reset and no compared cycle mismatched. The results are given in
the following table.

.. list-table:: Layout of the reduced build, RTL 0270b7b
   :header-rows: 1
   :widths: 10 10 12 14 14 10 14 16

   * - Unit
     - Cells after synthesis
     - Result
     - Setup slack WC, BC
     - Hold slack WC, BC
     - Route DRC violations
     - Wall time, peak memory
     - Target
   * - dl_csr
     - 22,315
     - pass
     - +636.1, +1,118.7 ps
     - +45.5, +33.3 ps
     - 0
     - 52 min, 12.4 GB
     - ``make pnr UNIT=csr``
   * - dl_mon
     - 45,089
     - pass
     - +269.1, +1,311.5 ps
     - +12.0, +1.4 ps
     - 0
     - 68 min, 15.6 GB
     - ``make pnr UNIT=mon``
   * - dl_ted
     - 48,185
     - pass
     - +1,207.9, +1,708.9 ps
     - +63.9, +33.2 ps
     - 0
     - 50 min, 15.7 GB
     - ``make pnr UNIT=ted``
   * - dl_frame
     - 60,544
     - out of memory in detailed routing
     - +108.6, +1,436.6 ps
     - +0.7, +0.2 ps
     - not routed
     - 73 min, 21.9 GB
     - ``make pnr UNIT=frame PNR_MEM_GB=22``
   * - dl_foe
     - 203,541
     - stopped after global route
     - +271.1, +1,262.9 ps
     - +29.6, +0.1 ps
     - not routed
     - 95 min, 4.7 GB
     - ``make pnr UNIT=foe PNR_CORES=4 PNR_TARGETS=grt``

The other units have not been laid out, so ``make pnr`` fails (KI-337).

Netlist Check
-------------

``make gate UNIT=<unit>`` runs a top-level test on the RTL with a recorder
bound to the unit, then replays the recorded inputs into the unit netlist in
Icarus with the ASAP7 RVT cell models. Every output must be known on the first
cycle after ``rst_n`` is released and must equal the recording on every later
cycle.

The netlist starts from X and is replayed twice, with the output of every flop
and latch forced to 0 through reset in the first replay and to 1 in the
second, and both replays must pass. The ASAP7 flops have no reset pin, so
synthesis builds each synchronous reset into the next-state logic, and ABC can
fold it with the flop's own output into a form such as ``(a | q) & (~q | b)``.
That form is 0 in reset for either value of ``q``, but it stays X in
simulation while ``q`` is X, so a replay from X alone can fail on a correct
netlist. A flop that its reset does not set keeps the forced value or one
computed from the forced outputs, so a missing reset still shows in at least
one of the two replays. A flop on a gated clock that is not clocked in reset
keeps its X. The bench is written by ``syn/gate/gen_gate_bench.py``.

``out.data`` and ``out.foe_phase`` of dl_foe leave datapath registers without
reset (the input register, the derotators and the phase delay line), which
hold X from reset until the first block has passed through them. The bench
therefore compares these two ports, and checks them for unknown bits after
reset, only on the cycles on which the recording has the live flag of
``out.sb`` set. The flag is compared on every cycle. The data outputs of dl_frame, dl_demap and dl_err listed under KI-200
are compared on every cycle, because the qualification has not been added to
the bench for these units.

The check was run on the three layout netlists given in the following
table, with ``top_regs`` as the test and, for the routed netlists, also with
``top_smoke`` (``GATE_TEST='smoke +mu=11 +frames=40'``). The routed netlists
of dl_csr and dl_mon were recorded in a worktree of the RTL commit they were
laid out from, because the RTL of both units has changed since (the registered
clears and tap cancels of dl_csr, the output release and the
settled-frequency condition of dl_mon). They therefore check the layout of
that RTL and not of this release. Each run builds its own reduced top-level
testbench at two jobs, and the build sets the wall time and the peak memory
of the ``top_regs`` rows. The ``top_smoke`` rows start the testbench built
for ``top_regs`` with the plusargs of ``top_smoke`` and replay its recording
in the same way, so their wall time and memory are those of the recording and
the replay alone.

.. list-table:: Layout netlist checks, reduced build (``make gate``)
   :header-rows: 1
   :widths: 9 14 10 22 9 10 8 8 10

   * - Unit
     - Netlist
     - RTL
     - Target
     - Test
     - Cycles replayed, compared
     - Mismatching cycles
     - Outputs unknown after reset
     - Wall time, peak memory
   * - dl_csr
     - third layout run after global route (``5_1_grt``), with 4,843 hold
       buffers
     - earlier, not recorded
     - ``make gate UNIT=csr GATE_NETLIST=<results>/5_1_grt.odb.v``
     - ``top_regs``
     - 1,074, 1,058
     - 0
     - 0
     - not recorded
   * - dl_csr
     - fifth layout run, routed (``6_final.v``), 25,369 cells
     - 3bee085
     - ``make gate UNIT=csr GATE_NETLIST=<results>/6_final.v JOBS=2``
     - ``top_regs``
     - 1,074, 1,058
     - 0
     - 0
     - 11 min 8 s, 4,902 MB
   * - dl_csr
     - fifth layout run, routed (``6_final.v``)
     - 3bee085
     - the same, ``GATE_TEST='smoke +mu=11 +frames=40'``
     - ``top_smoke``
     - 5,775, 5,768
     - 0
     - 0
     - 15 s, 93 MB
   * - dl_mon
     - routed (``6_final.v``), 27,436 cells
     - 335e33a
     - ``make gate UNIT=mon GATE_NETLIST=<results>/6_final.v JOBS=2``
     - ``top_regs``
     - 1,074, 1,058
     - 0
     - 0
     - 10 min 44 s, 4,903 MB
   * - dl_mon
     - routed (``6_final.v``)
     - 335e33a
     - the same, ``GATE_TEST='smoke +mu=11 +frames=40'``
     - ``top_smoke``
     - 5,775, 5,768
     - 0
     - 0
     - 1 min 6 s, 115 MB

In the four replays of the routed netlists ``rst_n`` is released on cycle 7
and every output is known from cycle 1. The recorder of dl_csr covers 54
inputs (1,330 bits) and 25 outputs (2,886 bits), and that of dl_mon 57 inputs
(1,323 bits) and 21 outputs (466 bits). ``top_regs`` passed its 189 checks
and ``top_smoke`` its 12 in both recordings.

The whole reduced dl_top netlist is too large for Icarus on the build host.
The replays take about 4 kB of memory per cell (dl_demap and dl_err of this
release), so the 2.5 million cells of the eleven linked units alone would
need about 10 GB, and a simulation of every unit at once would also
need the netlists of all twelve units of one RTL. The netlists are therefore
checked unit by unit with ``make gate-units``, which records ``top_smoke``
(``GATE_TEST='smoke +mu=11 +frames=40'``) once on the RTL with a recorder
bound to each unit and replays each unit netlist from X.

The unit netlists of this release were recorded in one build with a recorder
on each of the twelve units (``make gate-units GATE_TEST='smoke +mu=11
+frames=40' JOBS=2``). The build took 30 min 39 s, including the wait for a
build slot, at a peak of 4,971 MB, and ``top_smoke`` passed its 12 checks in
the recording of 6,291 cycles. The testbench is that of RTL 7eedbd5, whose
units are those of RTL dfed44c. Every netlist is replayed with the present
bench, once with the flop and latch outputs forced to 0 through reset and
once forced to 1. The results are given in the following table.

.. list-table:: Unit netlists of this release replaying top_smoke (``make gate-units``, present bench)
   :header-rows: 1
   :widths: 10 9 9 12 14 12 10 24

   * - Unit
     - Cells
     - RTL
     - Cycles replayed, compared
     - Mismatching cycles, forced to 0 and to 1
     - Outputs unknown after reset, forced to 0 and to 1
     - Result
     - Wall time of each replay, peak memory
   * - dl_csr
     - 22,315
     - daf9c6c
     - 6,291, 6,284
     - 0, 0
     - 0, 0
     - pass
     - 3 s and 3 s, 83 MB
   * - dl_mon
     - 45,089
     - dfed44c
     - 6,291, 6,284
     - 0, 0
     - 0, 0
     - pass
     - 3 min 3 s and 2 min 57 s, 177 MB
   * - dl_ted
     - 48,185
     - daf9c6c
     - 6,291, 6,271
     - 0, 0
     - 0, 0
     - pass
     - 3 min 39 s and 3 min 56 s, 189 MB
   * - dl_frame
     - 60,061
     - daf9c6c
     - 6,291, 6,271
     - 141, 141
     - 2, 2
     - fail
     - 4 min 46 s and 5 min 5 s, 236 MB
   * - dl_demap
     - 78,817
     - daf9c6c
     - 6,291, 6,284
     - 2,788, 2,788
     - 0, 0
     - fail
     - 2 min 36 s and 2 min 17 s, 293 MB
   * - dl_err
     - 87,249
     - daf9c6c
     - 6,291, 6,271
     - 105, 105
     - 1, 1
     - fail
     - 13 min 25 s and 13 min 49 s, 342 MB
   * - dl_ingress
     - 237,471
     - dfed44c
     - not run
     -
     -
     - not run
     -
   * - dl_interp
     - 274,996
     - daf9c6c
     - not run
     -
     -
     - not run
     -
   * - dl_foe
     - 203,541
     - dfed44c
     - not run
     -
     -
     - not run
     -
   * - dl_mimo
     - 356,135
     - daf9c6c
     - not run
     -
     -
     - not run
     -
   * - dl_grad
     - 457,871
     - 57e16cb
     - not run
     -
     -
     - not run
     -
   * - dl_cpr
     - 1,064,272
     - daf9c6c
     - not run
     -
     -
     - not run
     -

The dl_csr, dl_mon and dl_ted netlists match the recording on every compared
cycle in both replays. The mismatches listed for dl_demap are known values of
``m_axis_tdata``, ``tkeep``, ``tlast`` and ``tuser`` that differ from the
random power-up values of the RTL testbench, and those listed for dl_frame
and dl_err are unknown values of ``out.r``, ``out.dec`` and ``err.e``
(KI-200). A copy of the bench that compares these outputs only while the
recording has ``m_axis_tvalid``, ``out.valid`` or ``err.valid`` set, as the
bench does for the block data of dl_foe, replays the same recordings of
dl_demap, dl_frame and dl_err exactly in both runs, so every mismatch falls
on a cycle with the valid flag low. By the same measure the netlists of dl_foe, dl_ingress,
dl_interp, dl_mimo and dl_cpr need about 1 to 5 GB each. They have not been
replayed with the present bench, nor has the dl_grad netlist of RTL 57e16cb
(KI-331).

The earlier results, made with the earlier bench, are given in the following
table. The dl_csr and dl_ted netlists in it are those of the RTL before their
outputs were registered.

.. list-table:: Unit netlists replaying top_smoke, reduced build (``make gate-units``)
   :header-rows: 1
   :widths: 14 10 14 12 14 12 12 12

   * - Unit
     - Cells
     - Cycles replayed, compared
     - Mismatching cycles
     - Outputs unknown after reset
     - Result
     - Wall time
     - Peak memory
   * - dl_csr
     - 22,080
     - 5,775, 5,768
     - 0
     - 0
     - pass
     - 4 s
     - 233 MB
   * - dl_mon
     - 26,909
     - 5,775, 5,768
     - 0
     - 0
     - pass
     - 3 min 21 s
     - 309 MB
   * - dl_ted
     - 47,569
     - 5,775, 5,755
     - 0
     - 0
     - pass
     - 5 min 4 s
     - 498 MB
   * - dl_frame
     - 60,311
     - 5,775, 5,755
     - 141
     - 2 (``out.r``, ``out.dec``)
     - fail (KI-200)
     - 6 min 37 s
     - 644 MB
   * - dl_demap
     - 79,372
     - 5,775, 5,768
     - 2,084
     - 4 (``m_axis_tdata``, ``tkeep``, ``tlast``, ``tuser``)
     - fail (KI-200)
     - 2 min 37 s
     - 812 MB
   * - dl_err
     - 86,715
     - 5,775, 5,755
     - 105
     - 1 (``err.e``)
     - fail (KI-200)
     - 14 min 48 s
     - 914 MB

Every mismatch of dl_frame is an unknown value of ``out.r`` or ``out.dec``
while ``out.valid`` is low, and every mismatch of dl_demap is an unknown value
of the stream data, keep, last or user signals while ``m_axis_tvalid`` is
low, on the cycles from 7 to 2,090. Every known bit of both netlists
equals the RTL on all compared cycles. dl_err leaves ``err.e`` unknown after
reset, and whether every one of its mismatches is an unknown value while
``err.valid`` is low has not been checked. dl_csr, dl_mon, dl_ted and dl_frame
were recorded in one build and dl_demap and dl_err in a second, made when
their netlists of this RTL existed. The dl_ingress netlist came after the
second build, and the linked dl_cpr netlist came later, so neither has been
replayed. The dl_interp netlist and the dl_mimo netlist of RTL d1e5963 have
not been replayed.

The tables above and the next one were made with the earlier bench, which
replayed once from X without the forced outputs and compared every output on
every cycle. The synthesis netlists of dl_mon, dl_frame, dl_foe and dl_ingress of RTL
fd435a1 were recorded in a fifth build (``make gate-units GATE_UNITS='mon
frame foe ingress' JOBS=2``, build and record from 09:32 to 09:44 at a peak
of 5,452 MB, replays 35 minutes). Their results are given in the following
table.

.. list-table:: Unit netlists of RTL fd435a1 replaying top_smoke (``make gate-units``)
   :header-rows: 1
   :widths: 14 14 14 16 22 20

   * - Unit
     - Cycles replayed, compared
     - Mismatching cycles
     - First cycle every output is known
     - Outputs unknown after reset
     - Result
   * - dl_mon
     - 5,775, 5,768
     - 5,548
     - 1
     - 0, ``regs.count`` and ``regs.status`` unknown from cycle 227
     - fail (KI-331)
   * - dl_frame
     - 5,775, 5,755
     - 141
     - 161
     - 2 (``out.r``, ``out.dec``)
     - fail (KI-200)
   * - dl_foe
     - 5,775, 5,755
     - 4,144
     - 123
     - 2 (``out.data``, ``out.foe_phase``)
     - fail (KI-331)
   * - dl_ingress
     - 5,775, 5,755
     - 0
     - 1
     - 0
     - pass

The unknown bits of dl_mon come from a flop whose reset synthesis folded over
its own output. Traced in a waveform of the replay, ``blocks[1]``, the second
bit of the step count of the acquisition state, stays X through reset because
its next state in the netlist is ``(a | q) & (~q | b)`` with ``a`` and ``b``
low in reset, which is 0 for either value of ``q``. The X reaches the timeout
compare and from cycle 227 reaches bits 8 to 11 of ``regs.status`` (the
restart and timeout group) and the restart counter (``regs.count`` bits 112
to 127). In dl_foe ``stat.foe_freq`` turns unknown on cycle 1,734 and every
output of the unit after it, so most of its 4,144 mismatching cycles come
from it. This X does not appear in the replays with forced outputs, so it is
of the same kind, but its flop has not been traced. Its other
mismatches are ``out.data`` and ``out.foe_phase`` on the cycles before the
first live block reaches the output (cycle 128 of the recording), when both
ports hold X or the power-up values of the RTL. The same netlists and
recordings, replayed with the present bench (run by hand with the commands of
``make gate``), gave the results of the following table, which also holds the
dl_mon netlist of this release.

.. list-table:: Unit netlists replaying top_smoke with forced outputs in reset (present bench)
   :header-rows: 1
   :widths: 10 12 30 12 14 10 12

   * - Unit
     - RTL
     - Target
     - Cycles replayed, compared
     - Mismatching cycles, forced to 0 and to 1
     - Result
     - Wall time, peak memory
   * - dl_mon
     - 04e9b6d
     - ``make gate UNIT=mon GATE_NETLIST=<synthesis results>/1_2_yosys.v
       GATE_TEST='smoke +mu=11 +frames=40' JOBS=2``
     - 5,775, 5,768
     - 0, 0
     - pass
     - 15 min 24 s, 4,917 MB
   * - dl_mon
     - fd435a1
     - replay of the recording of the fifth build
     - 5,775, 5,768
     - 0, 0
     - pass
     - about 1 min each, not recorded
   * - dl_foe
     - fd435a1
     - replay of the recording of the fifth build, ``out.data`` and
       ``out.foe_phase`` compared on live blocks
     - 5,775, 5,755
     - 0, 0
     - pass
     - 25 min 52 s each, 774 MB

The dl_mon row of this release includes the top-level build with the
recorder, the recording (``top_smoke`` passed its 12 checks) and both
replays. In every replay of the table every output that the bench checks
is known on the first cycle after reset. The same dl_mon netlist replayed once from X without the
forced outputs, outside the flow, mismatches on one cycle (1,095), where
``ctl.eq_kick`` is unknown. Its X was traced to the ``u_sep.deficit``
registers of dl_mon_sep, which are reset in the RTL. The dl_foe replays
without the live qualification, forced to 0 and to 1, mismatched on 103
cycles each, all between cycles 8 and 122, every one of them in ``out.data`` or
``out.foe_phase`` with the live flag low, and ``stat.foe_freq`` stayed known.

The dl_grad netlist of RTL d1e5963 was recorded alone in a fourth build
(``make gate-units GATE_UNITS=grad``), and its replay was stopped at cycle
1,500 of 5,775 after 29 minutes at 1.7 GB, to leave memory for other jobs
beside a layout run. Ten of its twelve outputs were known after reset.
``tap.snap_seq`` and ``tap.snap_taps``, the snapshot registers, which have
no reset, were unknown after reset, and all 19 mismatches listed (cycles 8 to
23) are unknown values of these two ports. The dl_mon row is of its
netlist of this RTL, recorded in a third build with recorders on dl_mon,
dl_mimo and dl_grad, and its outputs are known from the first cycle of
reset. The replays
of the largest units would take about 4 GB (dl_mimo) and 5 GB (dl_grad) each
by the same measure. The glue of dl_top has no recorder and is
not replayed. So ``top_smoke`` has not been run on the whole dl_top netlist,
and the units not in the table have not been checked from X.
