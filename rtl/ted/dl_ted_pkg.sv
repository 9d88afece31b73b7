// =============================================================================
// dl_ted_pkg.sv : timing loop word lengths and NCO limits
// =============================================================================

package dl_ted_pkg;
  import dl_pkg::*;

  // ---------------------------------------------------------------------------
  // Gardner detector
  // ---------------------------------------------------------------------------
  localparam int POLS = 2;
  localparam int TED_D_W = SMP_W + 1;
  localparam int TED_PROD_W = TED_D_W + SMP_W;
  localparam int TED_LANE_W = TED_PROD_W + 2;
  localparam int TED_ERR_W = 28;
  localparam int EXT_LEN = ITP_LANES + 2;

  // ---------------------------------------------------------------------------
  // Loop filter
  // ---------------------------------------------------------------------------
  localparam int NCO_FRAC = 24;
  localparam int STEP_W = NCO_FRAC + 1;
  localparam int RES_W = NCO_FRAC + 2;
  localparam int INT_W = 31;
  localparam int INT_EXTRA = 8;
  localparam int ERR_GAIN_SHL = 15 - 2 * $clog2(LANES);
  localparam int PROP_W = 26;
  localparam int ERR_WIDE_W = TED_ERR_W + ERR_GAIN_SHL + INT_EXTRA + 1;
  localparam int SHIFT_W = 5;
  localparam int SPS_W = 16;
  localparam int SPS_SHL = NCO_FRAC - 15;
  localparam int STEP_RAW_W = 30;
  localparam int STEP_MIN = 16609444;
  localparam int STEP_MAX = 21053440;

  // ---------------------------------------------------------------------------
  // Lock metric
  // ---------------------------------------------------------------------------
  localparam int LOCK_F_W = 16;
  localparam int LOCK_LEAK = 4;
  localparam int LOCK_OUT_SHR = 4;
  localparam int LOCK_PRE_SHR = $clog2(LANES) + 2;

  // ---------------------------------------------------------------------------
  // NCO
  // ---------------------------------------------------------------------------
  localparam int CNT_LO = (4 * LANES) / 5 - 1;
  localparam int CNT_HI = LANES + 2;
  localparam int MULT_W = NCO_FRAC + $clog2(2 * CNT_HI + 1);
  localparam int MULT_HI = CNT_HI / 8;
  localparam int FILL_W = $clog2(LAT_INGRESS);

  typedef logic [STEP_W-1:0] step_t;
  typedef logic [RES_W-1:0] res_t;
  typedef logic [MULT_W-1:0] mult_t;
  typedef logic signed [MULT_W:0] cand_t;
  typedef logic signed [TED_ERR_W-1:0] ted_err_t;

endpackage
