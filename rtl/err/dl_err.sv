// =============================================================================
// dl_err.sv : CMA, RDE and DD-LMS error in the equalizer frame
// =============================================================================

module dl_err
  import dl_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
          dl_cpr_if.dst  cpr,
          dl_err_if.src  err,
          dl_cfg_if.unit cfg_if,
          dl_sfs_if.unit sfs,
          dl_ctl_if.sym  ctl
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================
  localparam int SQ_W = 2 * SYM_W;
  localparam int POWER_SHIFT = 6;
  localparam int DEV_W = 15;
  localparam int Q_W = SQ_W + 1 - POWER_SHIFT;
  localparam int U_W = SYM_W + DEV_W;
  localparam int DIFF_W = SYM_W + 1;
  localparam int TRIG_W = 10;
  localparam int ROT_W = U_W + TRIG_W;
  localparam int V_W = ROT_W + 1;
  // DD-LMS acts on both parts of the error and CMA on the radial part only,
  // so DD takes half the radial gain of CMA at the reference radius.
  localparam int DD_SHIFT = 9;
  localparam int ERR_SHIFT = 18;
  localparam int STAGES = 6;
  localparam int LEVEL_W = DEC_W / 2;

  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [11:0] radius_t;

  // ===========================================================================
  // Rings in units of 64 LSB^2 at the reference power, thresholds at the
  // mean ideal ring amplitude rounded up
  // ===========================================================================
  localparam int RINGS = 9;
  localparam int RADIUS_REF = 512;

  typedef logic [Q_W-1:0] ring_t[RINGS];

  localparam ring_t RADIUS_16 = '{102, 512, 922, 0, 0, 0, 0, 0, 0};
  localparam ring_t THRESH_16 = '{0, 269, 702, 0, 0, 0, 0, 0, 0};
  localparam ring_t RADIUS_64 = '{24, 122, 219, 317, 414, 610, 707, 902, 1195};
  localparam ring_t THRESH_64 = '{0, 64, 168, 266, 365, 508, 658, 802, 1044};
  localparam int USED_16 = 3;

  // ===========================================================================
  // Configuration and valid
  // ===========================================================================
  // Only the error fields of the set are used here
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t cfg_active;
  logic cfg_applied;
  /* verilator lint_on UNUSEDSIGNAL */

  dl_cfg_stage #(
      .SAMPLE(1'b0)
  ) u_cfg (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (cpr.step && cpr.sb.live),
      .seq      (cpr.sb.seq),
      .start_cnt(2'd0),
      .cfg_if   (cfg_if),
      .active   (cfg_active),
      .applied  (cfg_applied)
  );

  // Format and CMA radius per lane and output, with the block in stage 1
  typedef struct packed {
    radius_t radius;
    fmt_e    fmt;
  } lane_set_t;

  lane_set_t [1:0][SYMBOLS-1:0] lane_set;

  dl_cfg_lane #(
      .WIDTH($bits(lane_set_t))
  ) u_cfg_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .step        (cpr.step),
      .seq         (cpr.sb.seq),
      .cfg_if      (cfg_if),
      .sfs         (sfs),
      .active_value({cfg_active.cma_radius, cfg_active.fmt}),
      .commit_value({cfg_if.cfg.cma_radius, cfg_if.cfg.fmt}),
      .value       (lane_set)
  );

  seq_t seq_pipe  [STAGES];
  logic valid_pipe[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < STAGES; k++) seq_pipe[k] <= '0;
    end else if (cpr.step) begin
      seq_pipe[0] <= cpr.sb.seq;
      for (int k = 1; k < STAGES; k++) seq_pipe[k] <= seq_pipe[k-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < STAGES; k++) valid_pipe[k] <= 1'b0;
    end else if (cpr.step) begin
      valid_pipe[0] <= ctl.eq_run && cpr.sb.live;
      for (int k = 1; k < STAGES; k++) valid_pipe[k] <= valid_pipe[k-1];
    end
  end

  // ===========================================================================
  // Stage 1: squares, rotation table, decisions
  // ===========================================================================
  sym_blk_t                                  r1;
  logic      [1:0][SYMBOLS-1:0][   SQ_W-1:0] sq_re1;
  logic      [1:0][SYMBOLS-1:0][   SQ_W-1:0] sq_im1;
  logic      [1:0][SYMBOLS-1:0][LEVEL_W-1:0] level_re1;
  logic      [1:0][SYMBOLS-1:0][LEVEL_W-1:0] level_im1;
  logic      [1:0][SYMBOLS-1:0]              known1;
  trig_t     [1:0][SYMBOLS-1:0]              cos1;
  trig_t     [1:0][SYMBOLS-1:0]              sin1;
  trig_t     [1:0][SYMBOLS-1:0]              cos_table;
  trig_t     [1:0][SYMBOLS-1:0]              sin_table;
  logic      [1:0][SYMBOLS-1:0][        7:0] index;
  err_mode_e                                 ctl_mode1;
  logic                                      track1;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        index[i][n] = 8'((cpr.theta[i][n] + phase_t'(128)) >> 8);
      end
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_trig_out
    for (genvar n = 0; n < SYMBOLS; n++) begin : g_trig_sym
      dl_err_trig u_trig (
          .index (index[i][n]),
          .cosine(cos_table[i][n]),
          .sine  (sin_table[i][n])
      );
    end
  end

  // The error stages load on the step, so their clock is gated
  logic step_clk;

  dl_clkgate u_step_gate (
      .clk    (clk),
      .en     (cpr.step),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge step_clk) begin
    if (cpr.step || CLOCK_GATING) begin
      r1   <= cpr.r;
      cos1 <= cos_table;
      sin1 <= sin_table;
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          sq_re1[i][n]    <= SQ_W'(cpr.r[i][n].re * cpr.r[i][n].re);
          sq_im1[i][n]    <= SQ_W'(cpr.r[i][n].im * cpr.r[i][n].im);
          level_re1[i][n] <= cpr.dec[i][n][LEVEL_W-1:0];
          level_im1[i][n] <= cpr.dec[i][n][DEC_W-1:LEVEL_W];
        end
      end
    end
  end

  // Header and pilot symbols take the reference ring after frame lock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_mode1 <= ERR_CMA;
      track1    <= 1'b0;
      known1    <= '0;
    end else if (cpr.step) begin
      ctl_mode1 <= ctl.err_mode;
      track1    <= (ctl.state == ACQ_TRACK);
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          known1[i][n] <= (cpr.ksb[i][n].mark == MARK_HEADER) ||
              (cpr.ksb[i][n].mark == MARK_PILOT);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: modulus, ring comparisons, decision error
  // ===========================================================================
  // The block's own configuration is active from here on, the format and the
  // radius per lane.
  err_mode_e [1:0][SYMBOLS-1:0] mode_now;
  fmt_e      [1:0][SYMBOLS-1:0] fmt_now;
  radius_t   [1:0][SYMBOLS-1:0] radius_now;

  // Take the mode from the lane format. dl_mon sees a format change about
  // LAT_FRAME steps after this stage.
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        fmt_now[i][n]    = lane_set[i][n].fmt;
        radius_now[i][n] = lane_set[i][n].radius;
        if (cfg_active.err_force) mode_now[i][n] = cfg_active.err_mode;
        else if (!fmt_is_qam(fmt_now[i][n])) mode_now[i][n] = ERR_CMA;
        else if (track1) mode_now[i][n] = ERR_DD;
        else mode_now[i][n] = ctl_mode1;
      end
    end
  end

  // Decided level of a rail, the reference point for a known symbol
  function automatic diff_t level_value(input fmt_e fmt, input logic [LEVEL_W-1:0] level,
                                        input logic known, input logic negative);
    if (known) return negative ? -diff_t'(REF_LEVEL) : diff_t'(REF_LEVEL);
    unique case (fmt)
      FMT_16QAM: level_value = diff_t'(GRID_LEVEL[1][level]);
      FMT_64QAM: level_value = diff_t'(GRID_LEVEL[2][level]);
      default:   level_value = diff_t'(GRID_LEVEL[0][level]);
    endcase
  endfunction

  sym_blk_t                                r2;
  trig_t     [1:0][SYMBOLS-1:0]            cos2;
  trig_t     [1:0][SYMBOLS-1:0]            sin2;
  logic      [1:0][SYMBOLS-1:0][  Q_W-1:0] q2;
  logic      [1:0][SYMBOLS-1:0][RINGS-1:0] above2;
  diff_t     [1:0][SYMBOLS-1:0]            diff_re2;
  diff_t     [1:0][SYMBOLS-1:0]            diff_im2;
  err_mode_e [1:0][SYMBOLS-1:0]            mode2;
  fmt_e      [1:0][SYMBOLS-1:0]            fmt2;
  logic      [1:0][SYMBOLS-1:0]            known2;
  radius_t   [1:0][SYMBOLS-1:0]            radius2;

  logic      [1:0][SYMBOLS-1:0][   SQ_W:0] power1;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        power1[i][n] = (SQ_W + 1)'(sq_re1[i][n]) + (SQ_W + 1)'(sq_im1[i][n]);
      end
    end
  end

  always_ff @(posedge step_clk) begin
    if (cpr.step || CLOCK_GATING) begin
      r2   <= r1;
      cos2 <= cos1;
      sin2 <= sin1;
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          q2[i][n] <= Q_W'(power1[i][n] >> POWER_SHIFT);
          for (int j = 0; j < RINGS; j++) begin
            if (fmt_now[i][n] == FMT_64QAM) begin
              above2[i][n][j] <= power1[i][n] >= ((SQ_W + 1)'(THRESH_64[j]) << POWER_SHIFT);
            end else begin
              above2[i][n][j] <= (j < USED_16) &&
                  (power1[i][n] >= ((SQ_W + 1)'(THRESH_16[j]) << POWER_SHIFT));
            end
          end
          diff_re2[i][n] <= diff_t'(r1[i][n].re) - level_value(
              fmt_now[i][n], level_re1[i][n], known1[i][n], r1[i][n].re[SYM_W-1]);
          diff_im2[i][n] <= diff_t'(r1[i][n].im) - level_value(
              fmt_now[i][n], level_im1[i][n], known1[i][n], r1[i][n].im[SYM_W-1]);
        end
      end
    end
  end

  // Mode 3 acts as CMA
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fmt2    <= '0;
      known2  <= '0;
      radius2 <= '0;
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) mode2[i][n] <= ERR_CMA;
      end
    end else if (cpr.step) begin
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          mode2[i][n] <= (mode_now[i][n] == ERR_RDE || mode_now[i][n] == ERR_DD) ?
              mode_now[i][n] : ERR_CMA;
        end
      end
      fmt2    <= fmt_now;
      known2  <= known1;
      radius2 <= radius_now;
    end
  end

  // ===========================================================================
  // Stage 3: radius and modulus deviation
  // ===========================================================================
  logic [Q_W-1:0] radius[2][SYMBOLS];

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        if (mode2[i][n] != ERR_RDE) begin
          radius[i][n] = Q_W'(radius2[i][n]);
        end else if (known2[i][n]) begin
          radius[i][n] = Q_W'(RADIUS_REF);
        end else if (fmt2[i][n] == FMT_64QAM) begin
          radius[i][n] = RADIUS_64[0];
          for (int j = 1; j < RINGS; j++) begin
            if (above2[i][n][j]) radius[i][n] = RADIUS_64[j];
          end
        end else if (fmt2[i][n] == FMT_16QAM) begin
          radius[i][n] = RADIUS_16[0];
          for (int j = 1; j < USED_16; j++) begin
            if (above2[i][n][j]) radius[i][n] = RADIUS_16[j];
          end
        end else begin
          radius[i][n] = Q_W'(RADIUS_REF);
        end
      end
    end
  end

  sym_blk_t                                  r3;
  trig_t       [1:0][SYMBOLS-1:0]            cos3;
  trig_t       [1:0][SYMBOLS-1:0]            sin3;
  logic signed [1:0][SYMBOLS-1:0][DEV_W-1:0] dev3;
  diff_t       [1:0][SYMBOLS-1:0]            diff_re3;
  diff_t       [1:0][SYMBOLS-1:0]            diff_im3;
  logic        [1:0][SYMBOLS-1:0]            dd3;

  always_ff @(posedge step_clk) begin
    if (cpr.step || CLOCK_GATING) begin
      r3       <= r2;
      cos3     <= cos2;
      sin3     <= sin2;
      diff_re3 <= diff_re2;
      diff_im3 <= diff_im2;
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          dev3[i][n] <= DEV_W'(q2[i][n]) - DEV_W'(radius[i][n]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dd3 <= '0;
    end else if (cpr.step) begin
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) dd3[i][n] <= (mode2[i][n] == ERR_DD);
      end
    end
  end

  // ===========================================================================
  // Stage 4: error vector of the mode
  // ===========================================================================
  trig_t [1:0][SYMBOLS-1:0] cos4;
  trig_t [1:0][SYMBOLS-1:0] sin4;
  logic signed [1:0][SYMBOLS-1:0][U_W-1:0] u_re4;
  logic signed [1:0][SYMBOLS-1:0][U_W-1:0] u_im4;

  always_ff @(posedge step_clk) begin
    if (cpr.step || CLOCK_GATING) begin
      cos4 <= cos3;
      sin4 <= sin3;
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          if (dd3[i][n]) begin
            u_re4[i][n] <= U_W'(diff_re3[i][n]) <<< DD_SHIFT;
            u_im4[i][n] <= U_W'(diff_im3[i][n]) <<< DD_SHIFT;
          end else begin
            u_re4[i][n] <= U_W'(r3[i][n].re * $signed(dev3[i][n]));
            u_im4[i][n] <= U_W'(r3[i][n].im * $signed(dev3[i][n]));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 5: rotation products
  // ===========================================================================
  logic signed [1:0][SYMBOLS-1:0][ROT_W-1:0] re_cos5;
  logic signed [1:0][SYMBOLS-1:0][ROT_W-1:0] im_sin5;
  logic signed [1:0][SYMBOLS-1:0][ROT_W-1:0] re_sin5;
  logic signed [1:0][SYMBOLS-1:0][ROT_W-1:0] im_cos5;

  always_ff @(posedge step_clk) begin
    if (cpr.step || CLOCK_GATING) begin
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          re_cos5[i][n] <= ROT_W'($signed(u_re4[i][n]) * $signed(cos4[i][n]));
          im_sin5[i][n] <= ROT_W'($signed(u_im4[i][n]) * $signed(sin4[i][n]));
          re_sin5[i][n] <= ROT_W'($signed(u_re4[i][n]) * $signed(sin4[i][n]));
          im_cos5[i][n] <= ROT_W'($signed(u_im4[i][n]) * $signed(cos4[i][n]));
        end
      end
    end
  end

  // ===========================================================================
  // Stage 6: round and saturate
  // ===========================================================================
  localparam logic signed [V_W-1:0] HALF = V_W'(1) <<< (ERR_SHIFT - 1);
  localparam int SCALED_W = V_W - ERR_SHIFT;
  localparam logic signed [SCALED_W-1:0] ERR_MAX = SCALED_W'((1 << (ERR_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] ERR_MIN = -SCALED_W'(1 << (ERR_W - 1));

  function automatic logic signed [ERR_W-1:0] round_sat(input logic signed [V_W-1:0] value);
    logic signed [SCALED_W-1:0] scaled;
    scaled = SCALED_W'((value + HALF) >>> ERR_SHIFT);
    if (scaled > ERR_MAX) return ERR_MAX[ERR_W-1:0];
    if (scaled < ERR_MIN) return ERR_MIN[ERR_W-1:0];
    return scaled[ERR_W-1:0];
  endfunction

  err_t [1:0][SYMBOLS-1:0] e6;

  always_ff @(posedge step_clk) begin
    if (cpr.step || CLOCK_GATING) begin
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          e6[i][n].re <= round_sat(V_W'($signed(re_cos5[i][n])) - V_W'($signed(im_sin5[i][n])));
          e6[i][n].im <= round_sat(V_W'($signed(re_sin5[i][n])) + V_W'($signed(im_cos5[i][n])));
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign err.e     = e6;
  assign err.seq   = seq_pipe[STAGES-1];
  assign err.valid = valid_pipe[STAGES-1];

endmodule
