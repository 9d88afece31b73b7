// =============================================================================
// dl_foe.sv : frequency offset recovery and known-symbol sideband
// =============================================================================

module dl_foe
  import dl_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          dl_sym_if.dst   in,
          dl_ksym_if.src  out,
          dl_map_if.foe   map,
          dl_pilot_if.foe pilot,
          dl_cfg_if.unit  cfg_if,
          dl_ctl_if.sym   ctl,
          dl_stat_if.foe  stat
);

  localparam int TRIG_W = 12;
  localparam int TRIG_DEPTH = 1;
  localparam int ROT_DEPTH = 2;
  localparam int KSB_READ = 3;

  // Input register, table, products and rounded sums
  if (LAT_FOE != 1 + TRIG_DEPTH + ROT_DEPTH) begin : g_latency_check
    $error("dl_foe: the datapath has 4 stages, LAT_FOE is %0d", LAT_FOE);
  end

  logic step;
  logic live_in;

  assign step    = in.step;
  assign live_in = in.sb.live;

  // ===========================================================================
  // Active configuration
  // ===========================================================================
  // Only the carrier and pilot fields of the set are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t active;
  logic applied;
  /* verilator lint_on UNUSEDSIGNAL */

  // Void blocks take part in no configuration match.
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

  // ===========================================================================
  // NCO
  // ===========================================================================
  logic signed [PHASE_W-1:0] freq;
  logic                      clamp;
  phase_t                    block_freq_q;
  phase_t                    block_phase_q;
  phase_t                    lane_offset_q [SYMBOLS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_freq_q  <= '0;
      block_phase_q <= '0;
      for (int n = 0; n < SYMBOLS; n++) lane_offset_q[n] <= '0;
    end else if (step) begin
      block_freq_q  <= phase_t'(freq);
      block_phase_q <= block_phase_q + phase_t'(block_freq_q * SYMBOLS);
      for (int n = 0; n < SYMBOLS; n++) lane_offset_q[n] <= phase_t'(freq * n);
    end
  end

  // ===========================================================================
  // Stage 1: input
  // ===========================================================================
  sym_blk_t               sym_q;
  blk_sb_t                sb_q;
  phase_t   [SYMBOLS-1:0] theta;
  phase_t   [SYMBOLS-1:0] theta_q;
  logic                   live_q;

  always_comb begin
    for (int n = 0; n < SYMBOLS; n++) theta[n] = block_phase_q + lane_offset_q[n];
  end

  // The pipeline registers load on the step, so their clock is gated
  logic step_clk;

  dl_clkgate u_step_gate (
      .clk    (clk),
      .en     (step),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      sym_q   <= live_in ? in.data : '0;
      theta_q <= theta;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_q   <= '0;
      live_q <= 1'b0;
    end else if (step) begin
      sb_q   <= in.sb;
      live_q <= live_in;
    end
  end

  // ===========================================================================
  // Frequency loop
  // ===========================================================================
  logic qam;
  logic da_load;
  logic da_update;
  phase_t da_angle;
  logic [4:0] da_kp_shift;
  logic [4:0] da_ki_shift;
  logic [2:0] da_lock_len;
  logic [2:0] da_lock_th;
  logic loaded;
  logic settled;
  logic load_made;
  logic pilot_made;

  assign qam = fmt_is_qam(active.fmt);

  dl_foe_det u_det (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .sym_in     (sym_q),
      .live_in    (live_q),
      .freeze_in  (active.foe_freeze),
      .qam_in     (qam),
      .kp_shift_in(active.foe_kp_shift),
      .ki_shift_in(active.foe_ki_shift),
      .lock_len_in(active.foe_lock_len),
      .lock_th_in (active.foe_lock_th),
      .run        (ctl.foe_run),
      .da_load    (da_load),
      .da_update  (da_update),
      .da_angle   (da_angle),
      .da_kp_shift(da_kp_shift),
      .da_ki_shift(da_ki_shift),
      .da_lock_len(da_lock_len),
      .da_lock_th (da_lock_th),
      .loaded     (loaded),
      .load_made  (load_made),
      .pilot_made (pilot_made),
      .settled    (settled),
      .freq       (freq),
      .clamp      (clamp)
  );

  assign stat.foe_freq   = freq;
  assign stat.foe_clamp  = clamp;
  assign stat.foe_loaded = loaded;
  assign stat.foe_final  = settled;

  // ===========================================================================
  // Known-symbol sideband
  // ===========================================================================
  ksb_blk_t                       ksb_read;
  logic        [1:0][SYMBOLS-1:0] first_read;
  logic        [1:0][SYMBOLS-1:0] last_read;
  hdr_weight_t [1:0][SYMBOLS-1:0] weight_read;
  logic                           taken;
  logic                           mapped;
  logic                           frame_change;

  // P or M changes at this block
  assign frame_change = live_in && cfg_if.pend && (in.sb.seq == cfg_if.target) &&
      ((cfg_if.cfg.pilot_period != active.pilot_period) ||
       (cfg_if.cfg.pilot_groups != active.pilot_groups));

  dl_foe_ksb u_ksb (
      .clk         (clk),
      .rst_n       (rst_n),
      .step        (step),
      .live        (live_in),
      .seq         (in.sb.seq),
      .period      (active.pilot_period),
      .groups      (active.pilot_groups),
      .bank_sel    (active.pilot_bank),
      .bank_reset  (cfg_if.cfg.pilot_bank),
      .frame_change(frame_change),
      .map         (map),
      .pilot       (pilot),
      .ksb         (ksb_read),
      .hdr_first   (first_read),
      .hdr_last    (last_read),
      .hdr_weight  (weight_read),
      .taken       (taken),
      .mapped      (mapped)
  );

  dl_step_delay #(
      .WIDTH($bits(ksb_blk_t)),
      .DEPTH(LAT_FOE - KSB_READ),
      .CLEAR(1'b1)
  ) u_ksb_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (ksb_read),
      .dout (out.ksb)
  );

  // ===========================================================================
  // Data-aided detector
  // ===========================================================================
  // Each block is stamped with the load flag and the settled tag as the NCO
  // saw them, so only blocks derotated with the loaded frequency steer the
  // pilot loop.
  localparam int DA_CTRL_W = 24;

  logic                                     nco_loaded_q;
  logic                                     nco_settled_q;
  logic                                     stamp_q;
  logic                                     settled_stamp_q;
  logic                                     taken_q;
  logic        [          1:0][SYMBOLS-1:0] first_out;
  logic        [          1:0][SYMBOLS-1:0] last_out;
  hdr_weight_t [          1:0][SYMBOLS-1:0] weight_out;
  logic        [DA_CTRL_W-1:0]              da_ctrl_in;
  logic        [DA_CTRL_W-1:0]              da_ctrl;
  logic                                     da_taken;
  logic                                     da_stamp;
  logic                                     da_settled_stamp;
  logic                                     da_qam;
  logic                                     da_freeze;
  logic        [          4:0]              da_kp_in;
  logic        [          4:0]              da_ki_in;
  logic        [          2:0]              da_hdr_avg;
  logic        [          2:0]              da_lock_len_in;
  logic        [          2:0]              da_lock_th_in;
  logic                                     da_restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_loaded_q    <= 1'b0;
      nco_settled_q   <= 1'b0;
      stamp_q         <= 1'b0;
      settled_stamp_q <= 1'b0;
      taken_q         <= 1'b0;
    end else if (step) begin
      nco_loaded_q    <= loaded;
      nco_settled_q   <= settled;
      stamp_q         <= nco_loaded_q;
      settled_stamp_q <= nco_settled_q;
      taken_q         <= taken;
    end
  end

  assign da_ctrl_in = {
    taken_q,
    stamp_q,
    settled_stamp_q,
    qam,
    active.foe_freeze,
    active.foe_kp_shift,
    active.foe_ki_shift,
    active.foe_hdr_avg,
    active.foe_lock_len,
    active.foe_lock_th
  };

  dl_step_delay #(
      .WIDTH(DA_CTRL_W),
      .DEPTH(LAT_FOE - 1),
      .CLEAR(1'b1)
  ) u_da_ctrl_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (da_ctrl_in),
      .dout (da_ctrl)
  );

  assign {da_taken, da_stamp, da_settled_stamp, da_qam, da_freeze, da_kp_in, da_ki_in,
          da_hdr_avg, da_lock_len_in, da_lock_th_in} = da_ctrl;

  // A step without foe_run restarts the collection as a mapping does, so each
  // acquisition attempt loads from headers seen after it.
  assign da_restart = da_taken || !ctl.foe_run;

  dl_step_delay #(
      .WIDTH((4 + 2 * HDR_WEIGHT_W) * SYMBOLS),
      .DEPTH(LAT_FOE - KSB_READ),
      .CLEAR(1'b1)
  ) u_edge_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  ({first_read, last_read, weight_read}),
      .dout ({first_out, last_out, weight_out})
  );

  dl_foe_da u_da (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .sym_in     (out.data),
      .ksb_in     (out.ksb),
      .first_in   (first_out),
      .last_in    (last_out),
      .weight_in  (weight_out),
      .live_in    (out.sb.live),
      .taken_in   (da_restart),
      .stamp_in   (da_stamp),
      .qam_in     (da_qam),
      .freeze_in  (da_freeze),
      .kp_shift_in(da_kp_in),
      .ki_shift_in(da_ki_in),
      .hdr_avg_in (da_hdr_avg),
      .lock_len_in(da_lock_len_in),
      .lock_th_in (da_lock_th_in),
      .load_made  (load_made),
      .pilot_made (pilot_made),
      .load       (da_load),
      .update     (da_update),
      .angle      (da_angle),
      .kp_shift   (da_kp_shift),
      .ki_shift   (da_ki_shift),
      .lock_len   (da_lock_len),
      .lock_th    (da_lock_th),
      .loaded     (loaded),
      .perr       (stat.foe_perr)
  );

  // ===========================================================================
  // Derotation
  // ===========================================================================
  // The table index is taken from the phase sum in parallel with stage 1, and
  // the quadrant fold and the saturation share the stages before them, so the
  // derotated block leaves the rounding stage as the output register.
  sym_blk_t sym_late;

  dl_step_delay #(
      .WIDTH($bits(sym_blk_t)),
      .DEPTH(TRIG_DEPTH)
  ) u_sym_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (sym_q),
      .dout (sym_late)
  );

  for (genvar n = 0; n < SYMBOLS; n++) begin : g_lane
    logic signed [TRIG_W-1:0] cos_val;
    logic signed [TRIG_W-1:0] sin_val;

    dl_sincos #(
        .QUADRANT_STAGE(1'b0)
    ) u_sincos (
        .clk    (clk),
        .step   (step),
        .phase  (theta[n]),
        .cos_out(cos_val),
        .sin_out(sin_val)
    );

    for (genvar p = 0; p < 2; p++) begin : g_pol
      dl_derotate #(
          .CLIP_STAGE(1'b0)
      ) u_derotate (
          .clk    (clk),
          .step   (step),
          .sym_in (sym_late[p][n]),
          .cos_in (cos_val),
          .sin_in (sin_val),
          .sym_out(out.data[p][n])
      );
    end
  end

  // ===========================================================================
  // Sideband and phase to the output
  // ===========================================================================
  blk_sb_t sb_late;
  logic    fo_final;

  dl_step_delay #(
      .WIDTH($bits(blk_sb_t)),
      .DEPTH(TRIG_DEPTH + ROT_DEPTH),
      .CLEAR(1'b1)
  ) u_sb_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (sb_q),
      .dout (sb_late)
  );

  assign fo_final = da_settled_stamp;

  always_comb begin
    out.sb          = sb_late;
    out.sb.fo_final = fo_final;
  end

  dl_step_delay #(
      .WIDTH(SYMBOLS * PHASE_W),
      .DEPTH(TRIG_DEPTH + ROT_DEPTH)
  ) u_theta_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (theta_q),
      .dout (out.foe_phase)
  );

endmodule
