// =============================================================================
// dl_ingress_pkg.sv : ingress word lengths and block settings
// =============================================================================

package dl_ingress_pkg;
  import dl_pkg::*;

  // ---------------------------------------------------------------------------
  // Array shape
  // ---------------------------------------------------------------------------
  localparam int POLS = 2;
  localparam int RAILS = 2;
  localparam int RAIL_I = 0;
  localparam int RAIL_Q = 1;
  localparam int POL_X = 0;
  localparam int POL_Y = 1;

  // ---------------------------------------------------------------------------
  // DC removal
  // ---------------------------------------------------------------------------
  localparam int DC_FRAC = 16;
  localparam int DC_ACC_W = IN_W + DC_FRAC;
  localparam int DC_GROUP = 8;
  localparam int DC_GROUPS = (LANES + DC_GROUP - 1) / DC_GROUP;
  localparam int DC_PART_W = IN_W + $clog2(DC_GROUP);
  localparam int DC_SUM_W = IN_W + $clog2(DC_GROUP * DC_GROUP);
  localparam int DC_OUT_SHR = DC_FRAC - 2;
  localparam int CORR_W = IN_W + 3;

  // Steps from the lane sum to the update, to see the superframe flags
  localparam int DC_WAIT = 22;

  // Leak gear from the first lattice. A kept mean starts with a first gear
  // of 512 samples, a cleared one at the reset leak.
  localparam int DC_GROWTH_W = 4;
  localparam int DC_GROWTH_FIRST = 9 - $clog2(LANES);
  localparam int DC_GROWTH_CLEAR = 10;
  localparam int DC_GROWTH_MAX = 15;
  localparam int DC_COUNT_W = 14;
  localparam int DC_MEANS_W = POLS * RAILS * DC_ACC_W;

  // ---------------------------------------------------------------------------
  // IQ correction
  // ---------------------------------------------------------------------------
  localparam int IQ_EST_W = 10;
  localparam int IQ_FRAC = 9;
  localparam int IQ_ACC_W = 24;
  localparam int IQ_ACC_SHR = IQ_ACC_W - IQ_EST_W;
  localparam int IQ_PROD_W = IQ_EST_W + CORR_W;
  localparam int IQ_GPROD_W = IQ_EST_W + 2 + CORR_W;
  localparam int IQ_SQ_W = 2 * CORR_W;
  localparam int IQ_TERM_W = IQ_SQ_W + 1;
  localparam int IQ_GROUP = 4;
  localparam int IQ_TREE_LEVELS = 3;
  localparam int IQ_MAX_LANES = IQ_GROUP ** IQ_TREE_LEVELS;
  localparam int IQ_LANE_SHIFT = $clog2(LANES);
  localparam int IQ_SUM_W = IQ_TERM_W + $clog2(IQ_MAX_LANES);
  localparam int IQ_ERR_SHL = 8;
  localparam int IQ_ERR_W = IQ_ACC_W + 2;
  localparam int EST_GAIN = 0;
  localparam int EST_PHASE = 1;
  localparam int ESTS = 2;

  // Steps from the scaled step to the update, to see the superframe flags
  localparam int IQ_WAIT = 13;

  // ---------------------------------------------------------------------------
  // Superframe zones of the IQ estimate
  // ---------------------------------------------------------------------------
  localparam int ZONE_LEAD_SYMBOLS = 12;
  localparam int ZONE_TRAIL_SYMBOLS = 4;
  localparam int ZONE_LEAD = (ZONE_LEAD_SYMBOLS + SYMBOLS - 1) / SYMBOLS;
  localparam int ZONE_TRAIL = (ZONE_TRAIL_SYMBOLS + SYMBOLS - 1) / SYMBOLS;
  localparam int HDR_BLOCKS = HDR_LEN / SYMBOLS;
  localparam int ZONE_BLOCKS = ZONE_LEAD + HDR_BLOCKS + ZONE_TRAIL + 2;
  localparam int ZONE_START_LEAD = HDR_BLOCKS - 1 + LEAD_K;

  // Superframes whose zones leave fewer than 64 samples clear the DC mean
  localparam int DC_CLEAR_SPAN = 64 / LANES;

  // ---------------------------------------------------------------------------
  // Skew filter
  // ---------------------------------------------------------------------------
  localparam int SKEW_W = 9;
  localparam int SKEW_LIMIT = 128;
  localparam int SKEW_PHASES = 16;
  localparam int SKEW_TAPS = 8;
  localparam int SKEW_CENTER = 3;
  localparam int SKEW_INT_MAX = 8;
  localparam int SKEW_HIST_V = SKEW_INT_MAX;
  localparam int SKEW_HIST_U = SKEW_TAPS - 1;
  localparam int SKEW_QSEL_W = $clog2(SKEW_INT_MAX + 1);
  localparam int COEF_W = 12;
  localparam int COEF_FRAC = 10;
  localparam int FIR_PROD_W = CORR_W + COEF_W;
  localparam int FIR_SUM_W = FIR_PROD_W + 3;

  // ---------------------------------------------------------------------------
  // AGC
  // ---------------------------------------------------------------------------
  localparam int GAIN_FRAC = 8;
  localparam int AGC_ACC_W = 24;
  localparam int AGC_ACC_SHR = AGC_ACC_W - GAIN_W;
  localparam int AGC_PROD_W = CORR_W + GAIN_W + 1;
  localparam int SQ_W = 2 * SMP_W - 1;
  localparam int PWR_TERMS = POLS * LANES * RAILS;
  localparam int PWR_SUM_W = SQ_W + $clog2(PWR_TERMS);
  localparam int PWR_SHIFT = $clog2(POLS * LANES);
  localparam int PWR_W = PWR_SUM_W - PWR_SHIFT;
  localparam int TARGET_W = 16;
  localparam int AGC_ERR_SHL = 6;
  localparam int AGC_ERR_W = PWR_W + 2 + AGC_ERR_SHL;
  localparam int SETTLE_BLOCKS = 16;
  localparam int SETTLE_W = $clog2(SETTLE_BLOCKS + 1);
  localparam int TOL_SHIFT = 3;
  // The power filter spans the same number of symbols in every build
  localparam int SETTLE_LEAK = 3 + $clog2(64 / LANES);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef logic signed [IN_W-1:0] raw_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [IQ_EST_W-1:0] iq_est_t;
  typedef logic signed [IQ_ACC_W-1:0] iq_acc_t;

  // Settings captured with each block as it leaves the input register
  typedef struct packed {
    logic                            valid;
    logic                            mark;
    logic                            dc_en;
    logic [3:0]                      dc_shift;
    logic                            iq_en;
    logic                            iq_freeze;
    logic                            iq_override;
    logic [3:0]                      iq_shift;
    logic signed [1:0][IQ_EST_W-1:0] iq_gain;
    logic signed [1:0][IQ_EST_W-1:0] iq_phase;
    logic signed [SKEW_W-1:0]        skew;
    logic                            agc_run;
    logic                            agc_freeze;
    logic [TARGET_W-1:0]             agc_target;
    logic [3:0]                      agc_shift;
  } blk_set_t;

  // Settings of a block waiting for its IQ update
  typedef struct packed {
    logic                            valid;
    logic                            iq_en;
    logic                            iq_freeze;
    logic                            iq_override;
    logic signed [1:0][IQ_EST_W-1:0] iq_gain;
    logic signed [1:0][IQ_EST_W-1:0] iq_phase;
  } iq_set_t;

endpackage
