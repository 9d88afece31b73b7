// =============================================================================
// dl_pkg.sv : Dalian-DSP shared parameters and types
// =============================================================================

package dl_pkg;

  // ---------------------------------------------------------------------------
  // Build sizes
  // ---------------------------------------------------------------------------
`ifdef DL_FORMAL
  localparam int LANES = 4;
  localparam int MAX_TAPS = 8;
`elsif DL_REDUCED
  localparam int LANES = 8;
  localparam int MAX_TAPS = 8;
`elsif DL_SLICE
  // Synthesis only, a quarter of the full build's lanes with its 24 taps.
  // The equalizer window needs MAX_TAPS / 2 + 1 lanes, so 16 is the least.
  localparam int LANES = 16;
  localparam int MAX_TAPS = 24;
`else
  localparam int LANES = 64;
  localparam int MAX_TAPS = 24;
`endif
  localparam int SYMBOLS = LANES / 2;
  localparam int ITP_LANES = LANES + 2;
  localparam int WIN_LEN = LANES + 5;

  // ---------------------------------------------------------------------------
  // Clock gating of the rarely loaded banks, off with DL_NO_CLOCK_GATING
  // ---------------------------------------------------------------------------
`ifdef DL_NO_CLOCK_GATING
  localparam bit CLOCK_GATING = 1'b0;
`else
  localparam bit CLOCK_GATING = 1'b1;
`endif

  // ---------------------------------------------------------------------------
  // Word lengths
  // ---------------------------------------------------------------------------
  localparam int IN_W = 8;
  localparam int SMP_W = 10;
  localparam int SYM_W = 10;
  localparam int TAP_W = 10;
  localparam int ERR_W = 8;
  localparam int ACC_W = 24;
  localparam int PHASE_W = 16;
  localparam int MU_W = 10;
  localparam int LLR_W = 5;
  localparam int SEQ_W = 16;
  localparam int SLOT_W = 60;
  localparam int TUSER_W = 4;
  localparam int GAIN_W = 12;
  localparam int LOCK_W = 8;
  localparam int NV_W = 16;
  localparam int DEC_W = 6;
  localparam int SLIP_W = 8;
  localparam int OFFS_W = 6;
  localparam int POS_W = 13;
  localparam int PADDR_W = 12;
  localparam int IN_LANE_W = 4 * IN_W;
  localparam int IN_DATA_W = LANES * IN_LANE_W;
  // Bases reach LANES-1, and the NCO field keeps its width of the build
  localparam int BASE_W = $clog2(LANES + 3);
  localparam int CNT_W = $clog2(ITP_LANES + 1);

  // ---------------------------------------------------------------------------
  // Superframe and pilot memory
  // ---------------------------------------------------------------------------
  localparam int HDR_LEN = 64;
  localparam int MAX_PILOTS = 128;
  localparam int PILOT_BITS = 2 * 2 * (HDR_LEN + MAX_PILOTS);

  // ---------------------------------------------------------------------------
  // Unit latencies in steps at the unit's own domain step
  // ---------------------------------------------------------------------------
  localparam int CPR_LOOKAHEAD = 32 / SYMBOLS;
  localparam int SEG_BLOCKS = 128 / SYMBOLS;
  localparam int LAT_INGRESS = 14;
  localparam int LAT_INTERP = 18;
  // dl_mimo and dl_grad adder trees sum four terms per stage
  localparam int LAT_MIMO = 3 + ($clog2(2 * MAX_TAPS) + 1) / 2;
  localparam int LAT_FOE = 4;
  localparam int LAT_CPR = 27 + CPR_LOOKAHEAD;
  localparam int LAT_ERR = 6;
  localparam int LAT_GRAD = 5 + ($clog2(SYMBOLS) + 1) / 2;
  localparam int LAT_FRAME = 10 + SEG_BLOCKS;
  localparam int LAT_DEMAP = 12;

  // Stages of an adder tree that sums four terms per stage
  function automatic int tree_latency(input int count);
    int stages;
    int left;
    stages = 0;
    left   = count;
    while (left > 1) begin
      left   = (left + 3) / 4;
      stages = stages + 1;
    end
    return stages;
  endfunction

  // Update delay D and cross-domain lead K, in symbol blocks
  localparam int UPD_DELAY = LAT_MIMO + LAT_FOE + LAT_CPR + LAT_ERR + LAT_GRAD;
  localparam int REQ_DEPTH = LAT_MIMO + LAT_FOE + LAT_CPR + LAT_FRAME + LAT_DEMAP;
  localparam int LEAD_K = (REQ_DEPTH > UPD_DELAY ? REQ_DEPTH : UPD_DELAY) + 4 + 16;

  // ---------------------------------------------------------------------------
  // Complex words
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [SMP_W-1:0] im;
    logic signed [SMP_W-1:0] re;
  } smp_t;

  typedef struct packed {
    logic signed [SYM_W-1:0] im;
    logic signed [SYM_W-1:0] re;
  } sym_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] im;
    logic signed [TAP_W-1:0] re;
  } tap_t;

  typedef struct packed {
    logic signed [ERR_W-1:0] im;
    logic signed [ERR_W-1:0] re;
  } err_t;

  // Tap accumulator, 2^14 per tap LSB
  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } tap_acc_t;

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [SEQ_W-1:0] seq_t;

  typedef smp_t [1:0][LANES-1:0] smp_blk_t;
  typedef smp_t [1:0][ITP_LANES-1:0] itp_blk_t;
  typedef sym_t [1:0][SYMBOLS-1:0] sym_blk_t;
  typedef tap_t [1:0][1:0][MAX_TAPS-1:0] taps_t;
  typedef tap_acc_t [1:0][1:0][MAX_TAPS-1:0] acc_bank_t;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SHIFT_NONE   = 2'd0,
    SHIFT_DROP   = 2'd1,
    SHIFT_REPEAT = 2'd2
  } shift_e;

  typedef enum logic [1:0] {
    MARK_DATA   = 2'd0,
    MARK_HEADER = 2'd1,
    MARK_PILOT  = 2'd2
  } mark_e;

  typedef enum logic [1:0] {
    FMT_QPSK  = 2'd0,
    FMT_16QAM = 2'd1,
    FMT_64QAM = 2'd2
  } fmt_e;

  typedef enum logic [1:0] {
    ERR_CMA = 2'd0,
    ERR_RDE = 2'd1,
    ERR_DD  = 2'd2
  } err_mode_e;

  // ---------------------------------------------------------------------------
  // Constellation grid at the reference power
  // ---------------------------------------------------------------------------
  // The mean data power at the equalizer output is 32768 LSB^2 in every
  // format. Header and pilot symbols have this amplitude per rail.
  localparam int REF_LEVEL = 128;

  localparam int GRID_ROWS = 3;
  localparam int GRID_MAX = 8;

  typedef int grid_t[GRID_ROWS][GRID_MAX];

  // Rows QPSK, 16QAM, 64QAM. Levels are round(ideal), thresholds sit in
  // entries 1 .. L-1 at the mean of the neighbouring levels rounded up. The
  // unused entries repeat the outer level and hold a threshold no rail value
  // reaches.
  localparam int GRID_NONE = 4096;

  // verilog_format: off
  localparam grid_t GRID_LEVEL = '{
      '{-128,  128,  128,  128,  128,  128,  128,  128},
      '{-172,  -57,   57,  172,  172,  172,  172,  172},
      '{-196, -140,  -84,  -28,   28,   84,  140,  196}};
  localparam grid_t GRID_THRESH = '{
      '{0,    0, GRID_NONE, GRID_NONE, GRID_NONE, GRID_NONE, GRID_NONE, GRID_NONE},
      '{0, -114,    0,  115, GRID_NONE, GRID_NONE, GRID_NONE, GRID_NONE},
      '{0, -168, -112,  -56,    0,   56,  112,  168}};
  localparam grid_t GRID_LEVEL_QUARTER = '{
      '{ -32,   32,   32,   32,   32,   32,   32,   32},
      '{ -43,  -14,   14,   43,   43,   43,   43,   43},
      '{ -49,  -35,  -21,   -7,    7,   21,   35,   49}};
  localparam grid_t GRID_THRESH_QUARTER = '{
      '{0,    0, GRID_NONE, GRID_NONE, GRID_NONE, GRID_NONE, GRID_NONE, GRID_NONE},
      '{0,  -28,    0,   29, GRID_NONE, GRID_NONE, GRID_NONE, GRID_NONE},
      '{0,  -42,  -28,  -14,    0,   14,   28,   42}};
  // verilog_format: on

  // Level index of a rail value, the number of thresholds at or below it
  function automatic logic [2:0] grid_index(input grid_t thresh, input logic [1:0] row,
                                            input int value);
    logic [2:0] index;
    index = '0;
    for (int k = 1; k < GRID_MAX; k++) begin
      if (value >= thresh[row][k]) index = 3'(k);
    end
    return index;
  endfunction

  // Decision of every grid against its constant thresholds, then the format
  function automatic logic [2:0] grid_decide(input grid_t thresh, input fmt_e fmt,
                                             input int value);
    logic [2:0] index_qpsk;
    logic [2:0] index_16;
    logic [2:0] index_64;
    index_qpsk = grid_index(thresh, 0, value);
    index_16   = grid_index(thresh, 1, value);
    index_64   = grid_index(thresh, 2, value);
    unique case (fmt)
      FMT_16QAM: return index_16;
      FMT_64QAM: return index_64;
      default:   return index_qpsk;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Symbol block sideband
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              live;
    seq_t              seq;
    logic              slip;
    logic [SLIP_W-1:0] slip_syms;
    shift_e            shift;
    logic              shift_taps;
    smp_t [1:0][1:0]   dropped;
    logic              smp_cfg;
    logic [GAIN_W-1:0] agc_gain;
    logic [LOCK_W-1:0] ted_lock;
    logic              fo_final;
  } blk_sb_t;

  // Known symbol and mark of one symbol of one output
  typedef struct packed {
    mark_e      mark;
    logic [1:0] known;
  } ksb_t;

  typedef ksb_t [1:0][SYMBOLS-1:0] ksb_blk_t;

  // Weight of a header product in the coarse frequency estimate, 3 to 64
  localparam int HDR_WEIGHT_W = 7;
  typedef logic [HDR_WEIGHT_W-1:0] hdr_weight_t;

  // ---------------------------------------------------------------------------
  // Superframe start per output ahead of the X/Y alignment
  // ---------------------------------------------------------------------------
  // back holds up to ceil(16 / SYMBOLS) blocks, 8 in the formal build.
  localparam int SF_BACK_W = 4;
  localparam int SF_LANE_W = (SYMBOLS > 1) ? $clog2(SYMBOLS) : 1;

  typedef struct packed {
    logic [SF_BACK_W-1:0] back;
    logic [SF_LANE_W-1:0] lane;
  } sf_start_t;

  typedef fmt_e [1:0][SYMBOLS-1:0] fmt_blk_t;

  // ---------------------------------------------------------------------------
  // Acquisition controls from dl_mon
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ACQ_AGC    = 3'd0,
    ACQ_TIMING = 3'd1,
    ACQ_CMA    = 3'd2,
    ACQ_RDE    = 3'd3,
    ACQ_FRAME  = 3'd4,
    ACQ_FOE_DA = 3'd5,
    ACQ_TRACK  = 3'd6
  } acq_e;

  localparam int NUM_ACQ = 7;

  typedef enum logic [1:0] {
    KICK_NONE = 2'd0,
    KICK_REAL = 2'd1,
    KICK_CPLX = 2'd2
  } kick_e;

  // ---------------------------------------------------------------------------
  // Configuration fields, committed as one set
  // ---------------------------------------------------------------------------
  typedef struct packed {
    // Sample domain
    logic                     dc_en;
    logic [3:0]               dc_shift;
    logic                     iq_en;
    logic                     iq_freeze;
    logic                     iq_override;
    logic [3:0]               iq_shift;
    logic signed [1:0][9:0]   iq_gain;
    logic signed [1:0][9:0]   iq_phase;
    logic signed [8:0]        skew;
    logic                     agc_freeze;
    logic [15:0]              agc_target;
    logic [3:0]               agc_shift;
    logic [15:0]              sps;
    logic [4:0]               ted_kp_shift;
    logic [4:0]               ted_ki_shift;
    logic                     ted_freeze;
    // Equalizer
    fmt_e                     fmt;
    logic [4:0]               num_taps;
    logic [5:0]               num_samp;
    logic [4:0]               mu_shift;
    logic                     leak_en;
    logic [4:0]               leak_shift;
    logic                     eq_freeze;
    logic                     err_force;
    err_mode_e                err_mode;
    logic [11:0]              cma_radius;
    logic                     centroid_en;
    logic [15:0]              centroid_thresh;
    logic [7:0]               centroid_persist;
    logic                     sing_en;
    logic [7:0]               sing_thresh;
    // Carrier
    logic [4:0]               foe_kp_shift;
    logic [4:0]               foe_ki_shift;
    logic                     foe_freeze;
    logic [2:0]               foe_hdr_avg;
    logic [2:0]               foe_lock_len;
    logic [2:0]               foe_lock_th;
    logic [6:0]               cpr_window;
    logic                     cpr_bps;
    // Frame
    logic [7:0]               pilot_period;
    logic [7:0]               pilot_groups;
    logic [3:0]               miss_limit;
    logic [6:0]               hdr_thresh;
    logic                     pilot_bank;
    // Acquisition
    logic [NUM_ACQ-1:0][15:0] dwell;
    logic [NUM_ACQ-1:0][15:0] timeout;
    logic [15:0]              snr_floor;
    logic [7:0]               slip_burst;
    logic [NV_W-1:0]          nv_default;
    logic [LOCK_W-1:0]        ted_lock_thresh;
    logic [8:0]               rde_thresh;
    logic [3:0]               rde_window;
    logic [15:0]              da_bound;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Wrap-safe block sequence comparison
  // ---------------------------------------------------------------------------
  function automatic logic seq_ge(input seq_t a, input seq_t b);
    seq_t diff;
    diff = a - b;
    return !diff[SEQ_W-1];
  endfunction

  // True when target is one of the count blocks started at first
  function automatic logic seq_in(input seq_t first, input logic [1:0] count, input seq_t target);
    seq_t diff;
    diff = target - first;
    return diff < seq_t'(count);
  endfunction

  // 16QAM and 64QAM, the formats with a decision grid beyond the quadrant
  function automatic logic fmt_is_qam(input fmt_e fmt);
    return fmt == FMT_16QAM || fmt == FMT_64QAM;
  endfunction

endpackage
