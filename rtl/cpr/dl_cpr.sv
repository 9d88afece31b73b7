// =============================================================================
// dl_cpr.sv : carrier phase recovery by Viterbi-Viterbi or BPS
// =============================================================================

module dl_cpr
  import dl_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
          dl_ksym_if.dst in,
          dl_cpr_if.src  out,
          dl_cfg_if.unit cfg_if,
          dl_sfs_if.unit sfs,
          dl_ctl_if.sym  ctl
);

  localparam int TRIG_W = 12;
  localparam int WS_W = 27;
  localparam int HALF_W = 6;
  localparam int LA = CPR_LOOKAHEAD;
  localparam int EST_W = PHASE_W - 2;
  localparam int INDEX_W = 5;
  localparam int LEVEL_W = DEC_W / 2;

  // Stage numbers of the pipeline
  localparam int ST_WINDOW = 9 + LA;
  localparam int ST_SEARCH = ST_WINDOW + 3;
  localparam int ST_ANGLE = ST_WINDOW + 9;
  localparam int ST_PHASE = ST_ANGLE + 2;
  localparam int ST_THETA = ST_PHASE + 1;
  localparam int ST_TRIG = ST_PHASE + 3;
  localparam int ST_ROT = ST_TRIG + 3;
  localparam int ST_OUT = ST_ROT + 1;

  logic step;
  logic live_in;

  assign step    = in.step;
  assign live_in = in.sb.live;

  // ===========================================================================
  // Active configuration
  // ===========================================================================
  // Only the carrier and format fields of the set are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t active;
  logic applied;
  /* verilator lint_on UNUSEDSIGNAL */

  dl_cfg_stage #(
      .SAMPLE(1'b0)
  ) u_cfg_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (step && live_in),
      .seq      (in.sb.seq),
      .start_cnt(2'd0),
      .cfg_if   (cfg_if),
      .active   (active),
      .applied  (applied)
  );

  // Format per lane and output, with the block in stage 1
  fmt_blk_t fmt_lane;

  dl_cfg_lane #(
      .WIDTH($bits(fmt_e))
  ) u_cfg_lane (
      .clk         (clk),
      .rst_n       (rst_n),
      .step        (step),
      .seq         (in.sb.seq),
      .cfg_if      (cfg_if),
      .sfs         (sfs),
      .active_value(active.fmt),
      .commit_value(cfg_if.cfg.fmt),
      .value       (fmt_lane)
  );

  // ===========================================================================
  // Void blocks
  // ===========================================================================
  logic [ST_ANGLE-1:0] live_q;

  // live_q[k] belongs to the block in stage k + 1
  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= '0;
    else if (step) live_q <= {live_q[ST_ANGLE-2:0], live_in};
  end

  // ===========================================================================
  // Stage 1: input
  // ===========================================================================
  sym_blk_t               sym_q;
  blk_sb_t                sb_q;
  ksb_blk_t               ksb_q;
  phase_t   [SYMBOLS-1:0] foe_phase_q;

  // The pipeline registers load on the step, so their clock is gated
  logic                   step_clk;

  dl_clkgate u_step_gate (
      .clk    (clk),
      .en     (step),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      sym_q       <= live_in ? in.data : '0;
      foe_phase_q <= in.foe_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_q  <= '0;
      ksb_q <= '0;
    end else if (step) begin
      sb_q  <= in.sb;
      ksb_q <= in.ksb;
    end
  end

  // ===========================================================================
  // Estimator and segment starts per lane, with the block in stage 1
  // ===========================================================================
  logic     [1:0][SYMBOLS-1:0] bps_sel;
  logic     [1:0][SYMBOLS-1:0] known;
  logic     [1:0][SYMBOLS-1:0] seg_start;
  logic                        last_valid;
  logic     [1:0]              last_bps;
  fmt_e     [1:0]              last_grid;
  fmt_blk_t                    grid;
  sym_blk_t                    sym_vv;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        bps_sel[p][n] = fmt_is_qam(fmt_lane[p][n]) ||
            active.cpr_bps;
        grid[p][n] = fmt_is_qam(fmt_lane[p][n]) ?
            fmt_lane[p][n] : FMT_QPSK;
        known[p][n] = (ksb_q[p][n].mark == MARK_HEADER) || (ksb_q[p][n].mark == MARK_PILOT);
        sym_vv[p][n] = bps_sel[p][n] ? '0 : sym_q[p][n];
      end
    end
  end

  // A segment starts where the estimator or the grid of an output changes
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        logic before_bps;
        fmt_e before_grid;
        before_bps  = (n == 0) ? last_bps[p] : bps_sel[p][(n+SYMBOLS-1)%SYMBOLS];
        before_grid = (n == 0) ? last_grid[p] : grid[p][(n+SYMBOLS-1)%SYMBOLS];
        seg_start[p][n] = live_q[0] && (n != 0 || last_valid) &&
            ((bps_sel[p][n] != before_bps) || (grid[p][n] != before_grid));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_bps   <= '0;
      last_grid  <= '{default: FMT_QPSK};
    end else if (step && live_q[0]) begin
      last_valid <= 1'b1;
      for (int p = 0; p < 2; p++) begin
        last_bps[p]  <= bps_sel[p][SYMBOLS-1];
        last_grid[p] <= grid[p][SYMBOLS-1];
      end
    end
  end

  // ===========================================================================
  // Window sums and their angles
  // ===========================================================================
  logic signed [WS_W-1:0] sum_re[2][SYMBOLS];
  logic signed [WS_W-1:0] sum_im[2][SYMBOLS];
  phase_t                 angle [2][SYMBOLS];

  dl_cpr_window u_window (
      .clk    (clk),
      .rst_n  (rst_n),
      .step   (step),
      .sym_in (sym_vv),
      .live_in(live_q[0]),
      .half_in(active.cpr_window[HALF_W:1]),
      .sum_re (sum_re),
      .sum_im (sum_im)
  );

  for (genvar p = 0; p < 2; p++) begin : g_angle_pol
    for (genvar n = 0; n < SYMBOLS; n++) begin : g_angle_lane
      dl_cordic_vec #(
          .VEC_W(WS_W)
      ) u_cordic (
          .clk  (clk),
          .step (step),
          .x_in (sum_re[p][n]),
          .y_in (sum_im[p][n]),
          .angle(angle[p][n])
      );
    end
  end

  // ===========================================================================
  // Blind phase search
  // ===========================================================================
  logic [1:0][SYMBOLS-1:0][INDEX_W-1:0] search;
  logic [1:0][SYMBOLS-1:0][INDEX_W-1:0] search_late;
  logic [1:0][SYMBOLS-1:0]              bps_late;

  logic [1:0][SYMBOLS-1:0] vv_sel;

  assign vv_sel = ~bps_sel;

  dl_cpr_bps u_bps (
      .clk     (clk),
      .rst_n   (rst_n),
      .step    (step),
      .sym_in  (in.data),
      .live_in (live_in),
      .fmt_in  (fmt_lane),
      .known_in(known),
      .idle_in (vv_sel),
      .start_in(seg_start),
      .half_in (active.cpr_window[HALF_W:1]),
      .index   (search)
  );

  // The vector angle is the longer branch, so the search result waits for it.
  dl_step_delay #(
      .WIDTH($bits(search)),
      .DEPTH(ST_ANGLE - ST_SEARCH)
  ) u_search_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (search),
      .dout (search_late)
  );

  dl_step_delay #(
      .WIDTH($bits(bps_sel)),
      .DEPTH(ST_ANGLE - 1),
      .CLEAR(1'b1)
  ) u_select_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (bps_sel),
      .dout (bps_late)
  );

  // ===========================================================================
  // Raw estimate of the selected estimator
  // ===========================================================================
  // Half a turn is added to the angle because the QPSK fourth power points
  // at -1. A test phase index maps to (index - 16) * 512.
  logic signed [EST_W-1:0] est[2][SYMBOLS];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        if (bps_late[p][n]) begin
          est[p][n] = {~search_late[p][n][INDEX_W-1], search_late[p][n][INDEX_W-2:0], 9'd0};
        end else begin
          est[p][n] = {~angle[p][n][PHASE_W-1], angle[p][n][PHASE_W-2:2]};
        end
      end
    end
  end

  // ===========================================================================
  // Unwrap
  // ===========================================================================
  phase_t phase[2][SYMBOLS];
  logic   jump [2][SYMBOLS];

  dl_cpr_unwrap u_unwrap (
      .clk    (clk),
      .rst_n  (rst_n),
      .step   (step),
      .est_in (est),
      .live_in(live_q[ST_ANGLE-1]),
      .phase  (phase),
      .jump   (jump)
  );

  // ===========================================================================
  // Total phase
  // ===========================================================================
  phase_t [SYMBOLS-1:0]    foe_phase_late;
  phase_t [1:0][SYMBOLS-1:0] theta_q;
  phase_t [1:0][SYMBOLS-1:0] theta_late;
  logic [1:0][SYMBOLS-1:0] jump_flat;
  logic [1:0][SYMBOLS-1:0] jump_late;

  dl_step_delay #(
      .WIDTH($bits(foe_phase_q)),
      .DEPTH(ST_PHASE - 1)
  ) u_foe_phase_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (foe_phase_q),
      .dout (foe_phase_late)
  );

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) theta_q[p][n] <= foe_phase_late[n] + phase[p][n];
      end
    end
  end

  dl_step_delay #(
      .WIDTH($bits(theta_q)),
      .DEPTH(ST_OUT - ST_THETA - 1)
  ) u_theta_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (theta_q),
      .dout (theta_late)
  );

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int n = 0; n < SYMBOLS; n++) jump_flat[p][n] = jump[p][n];
    end
  end

  dl_step_delay #(
      .WIDTH($bits(jump_flat)),
      .DEPTH(ST_OUT - ST_PHASE - 1),
      .CLEAR(1'b1)
  ) u_jump_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (jump_flat),
      .dout (jump_late)
  );

  // ===========================================================================
  // Correction
  // ===========================================================================
  sym_blk_t sym_late;
  sym_blk_t sym_rot;

  dl_step_delay #(
      .WIDTH($bits(sym_blk_t)),
      .DEPTH(ST_TRIG - 1)
  ) u_sym_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (sym_q),
      .dout (sym_late)
  );

  for (genvar p = 0; p < 2; p++) begin : g_rot_pol
    for (genvar n = 0; n < SYMBOLS; n++) begin : g_rot_lane
      logic signed [TRIG_W-1:0] cos_val;
      logic signed [TRIG_W-1:0] sin_val;

      dl_sincos u_sincos (
          .clk    (clk),
          .step   (step),
          .phase  (phase[p][n]),
          .cos_out(cos_val),
          .sin_out(sin_val)
      );

      dl_derotate u_derotate (
          .clk    (clk),
          .step   (step),
          .sym_in (sym_late[p][n]),
          .cos_in (cos_val),
          .sin_in (sin_val),
          .sym_out(sym_rot[p][n])
      );
    end
  end

  // ===========================================================================
  // Sideband
  // ===========================================================================
  blk_sb_t  sb_late;
  ksb_blk_t ksb_late;

  fmt_blk_t fmt_late;

  dl_step_delay #(
      .WIDTH($bits(blk_sb_t) + $bits(ksb_blk_t)),
      .DEPTH(ST_OUT - 2),
      .CLEAR(1'b1)
  ) u_side_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  ({sb_q, ksb_q}),
      .dout ({sb_late, ksb_late})
  );

  dl_step_delay #(
      .WIDTH($bits(fmt_blk_t)),
      .DEPTH(ST_OUT - 2),
      .CLEAR(1'b1)
  ) u_fmt_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (fmt_lane),
      .dout (fmt_late)
  );

  // ===========================================================================
  // Output: decisions and registers
  // ===========================================================================
  // Level index of a rail on the grid of the format
  function automatic logic [LEVEL_W-1:0] level(input fmt_e fmt,
                                               input logic signed [SYM_W-1:0] value);
    return LEVEL_W'(grid_decide(GRID_THRESH, fmt, int'(value)));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.jump <= '0;
      out.sb   <= '0;
      out.ksb  <= '0;
    end else if (step) begin
      out.jump <= jump_late;
      out.sb   <= sb_late;
      out.ksb  <= ksb_late;
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      out.r     <= sym_rot;
      out.theta <= theta_late;
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          out.dec[p][n] <= {
            level(fmt_late[p][n], sym_rot[p][n].im), level(fmt_late[p][n], sym_rot[p][n].re)
          };
        end
      end
    end
  end

endmodule
