..
   =============================================================================
   register_map.rst : APB4 register map of dl_top
   =============================================================================

Registers
---------

The registers sit in a 4 KB window of byte addresses on the APB4 port. Every
register is one 32-bit word at a word-aligned address. Bits not listed in a
register table read as zero and ignore writes. The behaviour of the port, the
error cases and the shadow commit are specified in the Register Interface
section. The C header ``sw/dl_regs.h`` carries the same addresses and fields,
as ``DL_<REGISTER>`` offsets and ``DL_<REGISTER>_<FIELD>_SHIFT`` and ``_MASK``
pairs. The ERR_STATUS fields, which IRQ_MASK and IRQ_PEND share, are named
``DL_ERR_<FIELD>``.

The access types are the following:

* RW: read and write.
* RO: read only. Any write to a register that holds only RO fields gives
  PSLVERR and has no effect.
* W1C: read, and a write of 1 clears the bit. A write of 0 leaves it.
* WO: a write of 1 starts an action. The field reads as zero.

A field marked as shadowed is a shadow of one field of the configuration set.
It takes effect in the datapath only through a commit (``CTRL.COMMIT``) or a
datapath reset. The meaning of each configuration field is given in the
section of the unit that uses it.

Register Summary
~~~~~~~~~~~~~~~~

The following table lists the registers in address order. ``MAX_TAPS`` is 24
in the full build and 8 in the reduced build.

.. csv-table:: Register summary
   :header: "Offset", "Name", "Access", "Description"
   :widths: 18 20 12 50

   "0x000", "ID", "RO", "Block identifier"
   "0x004", "BUILD", "RO", "Build sizes"
   "0x008", "CTRL", "RW, WO", "Commit, datapath reset, counter clear"
   "0x00C", "STATUS", "RO", "Commit, bank, snapshot and acquisition status"
   "0x010", "COMMIT_SEQ", "RO", "Target block of the last commit"
   "0x014", "SEQ", "RO", "Last released block and superframe start"
   "0x018", "ERR_STATUS", "W1C", "Sticky error and event bits"
   "0x01C", "IRQ_MASK", "RW", "Interrupt enables"
   "0x020", "IRQ_PEND", "RO", "Enabled sticky bits"
   "0x040", "INGRESS", "RW", "DC, IQ and AGC controls (shadowed)"
   "0x044", "IQ_GAIN", "RW", "IQ gain override (shadowed)"
   "0x048", "IQ_PHASE", "RW", "IQ phase override (shadowed)"
   "0x04C", "SKEW", "RW", "X/Y skew (shadowed)"
   "0x050", "AGC_TARGET", "RW", "AGC power target (shadowed)"
   "0x054", "TED_SPS", "RW", "Nominal samples per symbol, 1.98 to 2.50 (shadowed)"
   "0x058", "TED_LOOP", "RW", "Timing loop gains (shadowed)"
   "0x05C", "EQ_CTRL", "RW", "Format, taps, positions, step (shadowed)"
   "0x060", "EQ_LEAK", "RW", "Tap leakage (shadowed)"
   "0x064", "ERR_CTRL", "RW", "Error mode and CMA radius (shadowed)"
   "0x068", "CENTROID", "RW", "Centroid control (shadowed)"
   "0x06C", "SING", "RW", "Singularity guard (shadowed)"
   "0x070", "FOE_LOOP", "RW", "Frequency loop gains (shadowed)"
   "0x074", "CPR", "RW", "Phase window (shadowed)"
   "0x078", "FRAME", "RW", "Superframe structure and lock (shadowed)"
   "0x07C", "PILOT_SEL", "RW", "Active pilot bank (shadowed)"
   "0x080", "ACQ_LIMIT", "RW", "SNR floor, slip burst, timing lock (shadowed)"
   "0x084", "NV_DEFAULT", "RW", "Noise variance before the first estimate (shadowed)"
   "0x088", "ACQ_LOCK", "RW", "RDE and data-aided FOE lock tests (shadowed)"
   "0x0A0 + 4*s", "ACQ_TIME[s]", "RW", "Dwell and timeout of state s = 0..6 (shadowed)"
   "0x100", "SIG_X", "RO", "Signal power, X"
   "0x104", "NOISE_X", "RO", "Noise power, X"
   "0x108", "SIG_Y", "RO", "Signal power, Y"
   "0x10C", "NOISE_Y", "RO", "Noise power, Y"
   "0x110", "NV", "RO", "Noise variance in use by the demapper"
   "0x114", "EST_COUNT", "RO", "Number of completed SNR estimates"
   "0x118", "CNT_HDR", "RO", "Header seen and missed counters"
   "0x11C", "CNT_SHIFT", "RO", "Slipped symbols and executed gearbox shifts"
   "0x120", "CNT_SLIP", "RO", "Slip and output drop counters"
   "0x124", "CNT_LOCK", "RO", "Lock and loss counters"
   "0x128", "CNT_EQ", "RO", "Centroid shift and singularity counters"
   "0x12C", "CNT_ACQ", "RO", "Cycle slip and restart counters"
   "0x130", "AGC_STAT", "RO", "AGC gain and timing lock metric"
   "0x134", "FOE_STAT", "RO", "Frequency estimate"
   "0x138", "IQ_GAIN_EST", "RO", "Blind IQ gain estimate"
   "0x13C", "IQ_PHASE_EST", "RO", "Blind IQ phase estimate"
   "0x140", "FRAME_STAT", "RO", "Swap, rotation and X/Y offset"
   "0x148", "CNT_CSLIP", "RO", "Cycle slips per polarization"
   "0x200", "TAP_CTRL", "RW, WO", "Tap snapshot and tap load requests"
   "0x208", "SNAP_TARGET", "RW", "Software target block of a snapshot"
   "0x20C", "LOAD_TARGET", "RW", "Software target block of a tap load"
   "0x210", "SNAP_SEQ", "RO", "Block of the captured snapshot"
   "0x214", "TAP_REQ_SEQ", "RO", "Targets of the last requests"
   "0x400 + 4*k", "SNAP_TAP[k]", "RO", "Captured tap k, k = 0 .. 4*MAX_TAPS-1"
   "0x600 + 4*k", "LOAD_TAP[k]", "RW", "Tap k to load, k = 0 .. 4*MAX_TAPS-1"
   "0x800 + 0x80*b + 4*w", "PILOT[b][w]", "RW", "Pilot bank b = 0..1, word w = 0..23"

Every other address is unmapped. In the reduced build the tap windows end at
``0x47C`` and ``0x67C``.

Control and Status
~~~~~~~~~~~~~~~~~~

ID (0x000) holds the constant ``0x444C0001``.

BUILD (0x004) gives the build sizes, as in the following table.

.. csv-table:: BUILD (0x004)
   :header: "Bits", "Field", "Access", "Reset", "Shadow", "Description"
   :widths: 10 18 8 10 8 46

   "7:0", "LANES", "RO", "LANES", "no", "Input lanes per polarization (64 or 8)"
   "15:8", "MAX_TAPS", "RO", "MAX_TAPS", "no", "Taps per filter (24 or 8)"
   "31:16", "LEAD_K", "RO", "LEAD_K", "no", "Lead of a commit in blocks (84 or 118)"

CTRL (0x008) starts a commit, holds the datapath reset and clears the
counters. Its fields are listed in the following table.

.. csv-table:: CTRL (0x008)
   :header: "Bits", "Field", "Access", "Reset", "Shadow", "Description"
   :widths: 10 18 8 10 8 46

   "0", "COMMIT", "WO", "0", "no", "Commit the shadow registers"
   "1", "DP_RESET", "RW", "0", "no", "Hold both datapath domains in reset"
   "2", "CNT_CLEAR", "WO", "0", "no", "Clear every counter of 0x118 to 0x12C and 0x148"

STATUS (0x00C) is read only, with the fields of the following table.

.. csv-table:: STATUS (0x00C)
   :header: "Bits", "Field", "Access", "Reset", "Shadow", "Description"
   :widths: 10 18 8 10 8 46

   "0", "COMMIT_PEND", "RO", "0", "no", "A commit has not yet passed the last symbol stage"
   "1", "SMP_PEND", "RO", "0", "no", "A commit has not yet reached the sample domain"
   "2", "COMMIT_WAIT", "RO", "0", "no", "A commit waits for its target search"
   "3", "IDLE_BANK_WR", "RO", "1", "no", "The pilot bank not in use may be written"
   "4", "ACTIVE_BANK", "RO", "0", "no", "Committed pilot bank"
   "5", "FOE_BANK", "RO", "0", "no", "Pilot bank in use by dl_foe"
   "6", "SNAP_PEND", "RO", "0", "no", "A tap snapshot is pending"
   "7", "LOAD_PEND", "RO", "0", "no", "A tap load is pending"
   "10:8", "ACQ_STATE", "RO", "0", "no", "Acquisition state (encoding in the Monitor section)"
   "11", "FRAME_LOCK", "RO", "0", "no", "Superframe lock"
   "12", "SF_VALID", "RO", "0", "no", "Superframe starts are published"
   "13", "NV_VALID", "RO", "0", "no", "NV holds an estimate, not NV_DEFAULT"
   "14", "AGC_SETTLED", "RO", "0", "no", "AGC settled"
   "15", "REL_VALID", "RO", "0", "no", "A block has been released since reset"

The reset values of FRAME_LOCK, SF_VALID, AGC_SETTLED, REL_VALID and FOE_BANK
are those of the datapath units, which are zero after either reset.

COMMIT_SEQ (0x010) holds the target block of the last commit in bits 15:0
(RO, reset 0). A commit absorbed by a datapath reset does not change it.

SEQ (0x014) shows the live sequence numbers, as in the following table.

.. csv-table:: SEQ (0x014)
   :header: "Bits", "Field", "Access", "Reset", "Shadow", "Description"
   :widths: 10 18 8 10 8 46

   "15:0", "REL_SEQ", "RO", "0", "no", "Sequence number of the last released block"
   "31:16", "SF_SEQ", "RO", "0", "no", "Published superframe start block"

ERR_STATUS (0x018) holds the sticky bits. A bit is set by its event and is
cleared by writing 1 to it. An event in the same cycle as the clearing write
wins, so the bit stays set. IRQ_MASK (0x01C) has the same layout, with 1
enabling the bit onto ``irq`` (RW, reset 0). IRQ_PEND (0x020) reads
ERR_STATUS AND IRQ_MASK (RO, reset 0). ``irq`` is a register that is high
from the cycle after IRQ_PEND becomes nonzero until the cycle after it
becomes zero again. The bits are listed in the following table.

.. csv-table:: ERR_STATUS (0x018)
   :header: "Bits", "Field", "Access", "Reset", "Shadow", "Set by"
   :widths: 10 18 8 10 8 46

   "0", "EB_SLIP", "W1C", "0", "no", "Elastic-buffer slip"
   "1", "FIFO_DROP", "W1C", "0", "no", "Output beat dropped at a full FIFO"
   "2", "TED_CLAMP", "W1C", "0", "no", "Timing loop at its range limit"
   "3", "FOE_CLAMP", "W1C", "0", "no", "Frequency loop at its range limit"
   "4", "FRAME_LOSS", "W1C", "0", "no", "Loss of superframe lock, or a lock lapse in tracking"
   "5", "CYCLE_SLIP", "W1C", "0", "no", "Cycle slip corrected at a pilot"
   "6", "SING", "W1C", "0", "no", "Singularity rebuild of the Y filters"
   "7", "CENT_SHIFT", "W1C", "0", "no", "Centroid shift executed"
   "8", "ACQ_RESTART", "W1C", "0", "no", "Acquisition restarted for any cause"
   "9", "TRACK", "W1C", "0", "no", "Acquisition entered tracking"
   "10", "ACQ_TIMEOUT", "W1C", "0", "no", "Restart after a state timeout"
   "11", "SLIP_BURST", "W1C", "0", "no", "Restart after a slip burst"
   "12", "SNR_LOW", "W1C", "0", "no", "Restart after SNR below the floor"
   "16", "SNAP_DONE", "W1C", "0", "no", "Tap snapshot captured"
   "17", "LOAD_DONE", "W1C", "0", "no", "Tap load executed"
   "18", "SNAP_CANCEL", "W1C", "0", "no", "Pending snapshot cancelled by a datapath reset"
   "19", "LOAD_CANCEL", "W1C", "0", "no", "Pending tap load cancelled by a datapath reset"
   "20", "COMMIT_DONE", "W1C", "0", "no", "Commit passed the last symbol stage"
   "21", "NV_UPDATE", "W1C", "0", "no", "New noise variance handed to the demapper"

Configuration
~~~~~~~~~~~~~

The registers from 0x040 to 0x0B8 hold the shadow configuration. Every field
is RW and shadowed. Signed fields are two's complement. The reset values are
the values that every unit uses after ``rst_n``.

The following table lists INGRESS (0x040).

.. csv-table:: INGRESS (0x040)
   :header: "Bits", "Field", "Access", "Reset", "Shadow", "cfg_t field"
   :widths: 10 18 8 10 8 46

   "0", "DC_EN", "RW", "1", "yes", "dc_en"
   "7:4", "DC_SHIFT", "RW", "10", "yes", "dc_shift"
   "8", "IQ_EN", "RW", "1", "yes", "iq_en"
   "9", "IQ_FREEZE", "RW", "0", "yes", "iq_freeze"
   "10", "IQ_OVERRIDE", "RW", "0", "yes", "iq_override"
   "15:12", "IQ_SHIFT", "RW", "10", "yes", "iq_shift"
   "16", "AGC_FREEZE", "RW", "0", "yes", "agc_freeze"
   "23:20", "AGC_SHIFT", "RW", "6", "yes", "agc_shift"

The following table lists the single-field and two-field registers of the
sample domain.

.. csv-table:: IQ_GAIN (0x044) to TED_LOOP (0x058)
   :header: "Register", "Bits", "Field", "Access", "Reset", "Shadow", "cfg_t field"
   :widths: 18 10 16 8 10 8 30

   "IQ_GAIN", "9:0", "X", "RW", "0", "yes", "iq_gain[0] (signed)"
   "IQ_GAIN", "25:16", "Y", "RW", "0", "yes", "iq_gain[1] (signed)"
   "IQ_PHASE", "9:0", "X", "RW", "0", "yes", "iq_phase[0] (signed)"
   "IQ_PHASE", "25:16", "Y", "RW", "0", "yes", "iq_phase[1] (signed)"
   "SKEW", "8:0", "SKEW", "RW", "0", "yes", "skew (signed)"
   "AGC_TARGET", "15:0", "TARGET", "RW", "0x1000", "yes", "agc_target"
   "TED_SPS", "15:0", "SPS", "RW", "0x8000", "yes", "sps"
   "TED_LOOP", "4:0", "KP_SHIFT", "RW", "8", "yes", "ted_kp_shift"
   "TED_LOOP", "12:8", "KI_SHIFT", "RW", "14", "yes", "ted_ki_shift"
   "TED_LOOP", "16", "FREEZE", "RW", "0", "yes", "ted_freeze"

The following table lists the equalizer and carrier registers.

.. csv-table:: EQ_CTRL (0x05C) to CPR (0x074)
   :header: "Register", "Bits", "Field", "Access", "Reset", "Shadow", "cfg_t field"
   :widths: 18 10 16 8 10 8 30

   "EQ_CTRL", "1:0", "FMT", "RW", "0", "yes", "fmt (0 QPSK, 1 16QAM, 2 64QAM)"
   "EQ_CTRL", "4", "FREEZE", "RW", "0", "yes", "eq_freeze"
   "EQ_CTRL", "12:8", "NUM_TAPS", "RW", "8", "yes", "num_taps"
   "EQ_CTRL", "21:16", "NUM_SAMP", "RW", "4", "yes", "num_samp"
   "EQ_CTRL", "28:24", "MU_SHIFT", "RW", "11", "yes", "mu_shift"
   "EQ_LEAK", "0", "LEAK_EN", "RW", "0", "yes", "leak_en"
   "EQ_LEAK", "12:8", "LEAK_SHIFT", "RW", "20", "yes", "leak_shift"
   "ERR_CTRL", "1:0", "ERR_MODE", "RW", "0", "yes", "err_mode (0 CMA, 1 RDE, 2 DD)"
   "ERR_CTRL", "4", "ERR_FORCE", "RW", "0", "yes", "err_force"
   "ERR_CTRL", "27:16", "CMA_RADIUS", "RW", "0x200", "yes", "cma_radius"
   "CENTROID", "0", "EN", "RW", "0", "yes", "centroid_en"
   "CENTROID", "15:8", "PERSIST", "RW", "16", "yes", "centroid_persist"
   "CENTROID", "31:16", "THRESH", "RW", "0x1000", "yes", "centroid_thresh"
   "SING", "0", "EN", "RW", "0", "yes", "sing_en"
   "SING", "15:8", "THRESH", "RW", "16", "yes", "sing_thresh"
   "FOE_LOOP", "4:0", "KP_SHIFT", "RW", "10", "yes", "foe_kp_shift"
   "FOE_LOOP", "7:5", "LOCK_TH", "RW", "3", "yes", "foe_lock_th (frequency-lock bound 2^LOCK_TH)"
   "FOE_LOOP", "12:8", "KI_SHIFT", "RW", "18", "yes", "foe_ki_shift"
   "FOE_LOOP", "16", "FREEZE", "RW", "0", "yes", "foe_freeze"
   "FOE_LOOP", "22:20", "HDR_AVG", "RW", "0", "yes", "foe_hdr_avg (headers per coarse estimate 2^min(HDR_AVG, 4))"
   "FOE_LOOP", "30:28", "LOCK_LEN", "RW", "0", "yes", "foe_lock_len (frequency-lock window 2^(LOCK_LEN + 5))"
   "CPR", "6:0", "WINDOW", "RW", "32", "yes", "cpr_window"
   "CPR", "8", "BPS", "RW", "0", "yes", "cpr_bps (blind phase search for QPSK)"

The following table lists the frame and acquisition registers. ACQ_TIME[s]
is indexed by the acquisition state encoding of the Monitor section.

.. csv-table:: FRAME (0x078) to ACQ_TIME[s] (0x0A0 + 4*s)
   :header: "Register", "Bits", "Field", "Access", "Reset", "Shadow", "cfg_t field"
   :widths: 18 10 16 8 10 8 30

   "FRAME", "7:0", "PILOT_PERIOD", "RW", "64", "yes", "pilot_period (P)"
   "FRAME", "15:8", "PILOT_GROUPS", "RW", "31", "yes", "pilot_groups (M)"
   "FRAME", "19:16", "MISS_LIMIT", "RW", "4", "yes", "miss_limit"
   "FRAME", "30:24", "HDR_THRESH", "RW", "108", "yes", "hdr_thresh"
   "PILOT_SEL", "0", "BANK", "RW", "0", "yes", "pilot_bank"
   "ACQ_LIMIT", "15:0", "SNR_FLOOR", "RW", "0", "yes", "snr_floor"
   "ACQ_LIMIT", "23:16", "SLIP_BURST", "RW", "0", "yes", "slip_burst"
   "ACQ_LIMIT", "31:24", "TED_LOCK_TH", "RW", "32", "yes", "ted_lock_thresh"
   "NV_DEFAULT", "15:0", "NV", "RW", "0x0400", "yes", "nv_default"
   "ACQ_LOCK", "8:0", "RDE_THRESH", "RW", "32", "yes", "rde_thresh"
   "ACQ_LOCK", "15:12", "RDE_WINDOW", "RW", "8", "yes", "rde_window"
   "ACQ_LOCK", "31:16", "DA_BOUND", "RW", "2048", "yes", "da_bound"
   "ACQ_TIME[s]", "15:0", "DWELL", "RW", "see below", "yes", "dwell[s]"
   "ACQ_TIME[s]", "31:16", "TIMEOUT", "RW", "see below", "yes", "timeout[s]"

The reset values of ACQ_TIME[s] are given in the following table. The
TIMEOUT of ACQ_FRAME also bounds the time in ACQ_TRACK without superframe
lock (the lock lapse of the Monitor section). ACQ_TIME[6] uses only DWELL,
which delays the output release of 16QAM and 64QAM in ACQ_TRACK.

.. csv-table:: ACQ_TIME reset values
   :header: "s", "Offset", "State", "DWELL", "TIMEOUT"
   :widths: 8 14 20 14 14

   "0", "0x0A0", "ACQ_AGC", "64", "4096"
   "1", "0x0A4", "ACQ_TIMING", "256", "8192"
   "2", "0x0A8", "ACQ_CMA", "1024", "0"
   "3", "0x0AC", "ACQ_RDE", "1024", "0"
   "4", "0x0B0", "ACQ_FRAME", "0", "16384"
   "5", "0x0B4", "ACQ_FOE_DA", "256", "0"
   "6", "0x0B8", "ACQ_TRACK", "0", "0"

Monitor
~~~~~~~

The monitor registers are read only. SIG_X, NOISE_X, SIG_Y and NOISE_Y hold
the last completed power estimates of the Monitor section in all 32 bits
(reset 0). The other monitor registers are listed in the following table.

.. csv-table:: NV (0x110) to CNT_ACQ (0x12C), and CNT_CSLIP (0x148)
   :header: "Register", "Bits", "Field", "Access", "Reset", "Shadow", "Description"
   :widths: 16 10 16 8 10 8 32

   "NV", "15:0", "NV", "RO", "0x0400", "no", "Noise variance on ``ctl.nv``"
   "EST_COUNT", "15:0", "COUNT", "RO", "0", "no", "Completed estimates, wraps"
   "CNT_HDR", "15:0", "HDR_SEEN", "RO", "0", "no", "Headers found in tracking"
   "CNT_HDR", "31:16", "HDR_MISS", "RO", "0", "no", "Headers missed in tracking"
   "CNT_SHIFT", "15:0", "SLIP_SYMS", "RO", "0", "no", "Symbols lost or repeated at slips"
   "CNT_SHIFT", "31:16", "SHIFT_DONE", "RO", "0", "no", "Executed gearbox shift requests"
   "CNT_SLIP", "15:0", "EB_SLIP", "RO", "0", "no", "Elastic-buffer slips"
   "CNT_SLIP", "31:16", "FIFO_DROP", "RO", "0", "no", "Dropped output beats"
   "CNT_LOCK", "15:0", "LOCK", "RO", "0", "no", "Entries into tracking"
   "CNT_LOCK", "31:16", "LOSS", "RO", "0", "no", "Losses of superframe lock and lock lapses"
   "CNT_EQ", "15:0", "CENT_SHIFT", "RO", "0", "no", "Centroid shifts"
   "CNT_EQ", "31:16", "SING", "RO", "0", "no", "Singularity rebuilds"
   "CNT_ACQ", "15:0", "CYCLE_SLIP", "RO", "0", "no", "Corrected cycle slips, both polarizations"
   "CNT_ACQ", "31:16", "RESTART", "RO", "0", "no", "Acquisition restarts"
   "CNT_CSLIP", "15:0", "X", "RO", "0", "no", "Corrected cycle slips, X"
   "CNT_CSLIP", "31:16", "Y", "RO", "0", "no", "Corrected cycle slips, Y"

The counters saturate at 0xFFFF. NV follows NV_DEFAULT until the first
estimate, so its reset value is the reset value of NV_DEFAULT.

The live status registers show the datapath outputs as they are in the cycle
of the read. They are listed in the following table.

.. csv-table:: AGC_STAT (0x130) to FRAME_STAT (0x140)
   :header: "Register", "Bits", "Field", "Access", "Reset", "Shadow", "Description"
   :widths: 16 10 16 8 10 8 32

   "AGC_STAT", "11:0", "AGC_GAIN", "RO", "unit", "no", "AGC gain"
   "AGC_STAT", "23:16", "TED_LOCK", "RO", "unit", "no", "Timing lock metric"
   "FOE_STAT", "15:0", "FREQ", "RO", "unit", "no", "Frequency estimate (signed)"
   "IQ_GAIN_EST", "9:0", "X", "RO", "unit", "no", "IQ gain estimate (signed)"
   "IQ_GAIN_EST", "25:16", "Y", "RO", "unit", "no", "IQ gain estimate (signed)"
   "IQ_PHASE_EST", "9:0", "X", "RO", "unit", "no", "IQ phase estimate (signed)"
   "IQ_PHASE_EST", "25:16", "Y", "RO", "unit", "no", "IQ phase estimate (signed)"
   "FRAME_STAT", "0", "SWAP", "RO", "unit", "no", "Outputs swapped"
   "FRAME_STAT", "3:2", "ROT_X", "RO", "unit", "no", "Quarter turns on X"
   "FRAME_STAT", "5:4", "ROT_Y", "RO", "unit", "no", "Quarter turns on Y"
   "FRAME_STAT", "13:8", "OFFSET", "RO", "unit", "no", "X/Y offset in symbols (signed)"

A reset value of "unit" is the reset value of the datapath unit that drives
the field.

Tap Snapshot and Load
~~~~~~~~~~~~~~~~~~~~~

TAP_CTRL (0x200) requests snapshots and loads. Its fields are listed in the
following table.

.. csv-table:: TAP_CTRL (0x200)
   :header: "Bits", "Field", "Access", "Reset", "Shadow", "Description"
   :widths: 10 18 8 10 8 46

   "0", "SNAP_REQ", "WO", "0", "no", "Request a tap snapshot"
   "1", "LOAD_REQ", "WO", "0", "no", "Request a tap load"
   "8", "SNAP_AT", "RW", "0", "no", "Snapshot at SNAP_TARGET, else LEAD_K ahead"
   "9", "LOAD_AT", "RW", "0", "no", "Load at LOAD_TARGET, else LEAD_K ahead"

The remaining tap registers are listed in the following table.

.. csv-table:: SNAP_TARGET (0x208) to LOAD_TAP[k]
   :header: "Register", "Bits", "Field", "Access", "Reset", "Shadow", "Description"
   :widths: 16 10 16 8 10 8 32

   "SNAP_TARGET", "15:0", "SEQ", "RW", "0", "no", "Snapshot block when SNAP_AT is 1"
   "LOAD_TARGET", "15:0", "SEQ", "RW", "0", "no", "Load block when LOAD_AT is 1"
   "SNAP_SEQ", "15:0", "SEQ", "RO", "0", "no", "Block of the captured snapshot"
   "TAP_REQ_SEQ", "15:0", "SNAP", "RO", "0", "no", "Target of the last snapshot request"
   "TAP_REQ_SEQ", "31:16", "LOAD", "RO", "0", "no", "Target of the last load request"
   "SNAP_TAP[k]", "9:0", "RE", "RO", "0", "no", "Real part (signed)"
   "SNAP_TAP[k]", "25:16", "IM", "RO", "0", "no", "Imaginary part (signed)"
   "LOAD_TAP[k]", "9:0", "RE", "RW", "0", "no", "Real part (signed)"
   "LOAD_TAP[k]", "25:16", "IM", "RW", "0", "no", "Imaginary part (signed)"

Tap word k holds tap ``m`` of filter ``h_ij`` (output ``i``, input ``j``,
0 for X and 1 for Y) at ``k = (2*i + j)*MAX_TAPS + m``.

Pilot Memory
~~~~~~~~~~~~

PILOT[b][w] (0x800 + 0x80*b + 4*w) holds bits ``[32*w +: 32]`` of pilot
bank ``b``, which is ``PILOT_BITS`` = 768 bits (24 words). Every field is
2 bits wide and holds one known symbol, as in the following table.

.. csv-table:: Pilot bank layout
   :header: "Bank bits", "Words", "Content"
   :widths: 24 12 50

   "[2*i +: 2], i = 0..63", "0 to 3", "X header symbol i"
   "[128 + 2*i +: 2], i = 0..63", "4 to 7", "Y header symbol i"
   "[256 + 2*k +: 2], k = 0..127", "8 to 15", "X pilot symbol k"
   "[512 + 2*k +: 2], k = 0..127", "16 to 23", "Y pilot symbol k"

Bit 0 of a symbol field is the sign of I and bit 1 the sign of Q, with 1
meaning negative. The words reset to 0 and are RW, except that the active
bank, and the released bank until STATUS.IDLE_BANK_WR is 1, refuse writes
with PSLVERR. Both banks can always be read.
