// =============================================================================
// dl_frame.sv : superframe lock, alignment and marking
// =============================================================================

module dl_frame
  import dl_pkg::*;
#(
    localparam int S        = SYMBOLS,
    localparam int METRIC_W = 7,
    localparam int DLY_W    = 5
) (
    input logic                 clk,
    input logic                 rst_n,
          dl_ksym_if.dst        search,
          dl_cpr_if.dst         in,
          dl_frm_if.src         out,
          dl_map_if.frame       map,
          dl_pilot_if.frame     pilot,
          dl_shift_if.requester shift,
          dl_cfg_if.unit        cfg_if,
          dl_ctl_if.sym         ctl,
          dl_stat_if.frame      stat,
          dl_sfs_if.frame       sfs
);

  // ===========================================================================
  // Header sequences
  // ===========================================================================
  logic [PILOT_BITS-1:0]                   bank;
  logic [           1:0][HDR_LEN-1:0][1:0] hdr;

  assign bank = pilot.bank[pilot.foe_bank];

  always_comb begin
    for (int i = 0; i < HDR_LEN; i++) begin
      hdr[0][i] = bank[2*i+:2];
      hdr[1][i] = bank[2*HDR_LEN+2*i+:2];
    end
  end

  // ===========================================================================
  // Header search
  // ===========================================================================
  logic [       1:0][1:0][S-1:0][METRIC_W-1:0] metric;
  logic                                        eval_live;
  seq_t                                        eval_seq;
  logic                                        eval_slip;
  logic [SLIP_W-1:0]                           eval_slip_syms;

  dl_frame_search u_search (
      .clk             (clk),
      .rst_n           (rst_n),
      .step            (search.step),
      .live            (search.sb.live),
      .seq             (search.sb.seq),
      .slip            (search.sb.slip),
      .slip_syms       (search.sb.slip_syms),
      .data            (search.data),
      .hdr             (hdr),
      .metric          (metric),
      .metric_live     (eval_live),
      .metric_seq      (eval_seq),
      .metric_slip     (eval_slip),
      .metric_slip_syms(eval_slip_syms)
  );

  // ===========================================================================
  // Configuration at the evaluation stage
  // ===========================================================================
  // Only the frame fields of the active set are used here
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t active;
  logic cfg_applied;
  /* verilator lint_on UNUSEDSIGNAL */

  dl_cfg_stage #(
      .SAMPLE(1'b0)
  ) u_cfg (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (search.step && eval_live),
      .seq      (eval_seq),
      .start_cnt(2'd0),
      .cfg_if   (cfg_if),
      .active   (active),
      .applied  (cfg_applied)
  );

  // The target block itself is evaluated with the committed set
  logic commit_hit;
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t eval_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign commit_hit = cfg_if.pend && (eval_seq == cfg_if.target);
  assign eval_cfg   = commit_hit ? cfg_if.cfg : active;

  // ===========================================================================
  // Lock controller
  // ===========================================================================
  logic             blk_valid;
  logic             blk_sf_start;
  logic             blk_abort;
  logic             blk_swap;
  logic             blk_ref;
  logic [DLY_W-1:0] blk_delay;
  logic             frame_swap;

  dl_frame_ctl u_ctl (
      .clk           (clk),
      .rst_n         (rst_n),
      .step          (search.step),
      .live          (eval_live),
      .metric        (metric),
      .eval_seq      (eval_seq),
      .eval_slip     (eval_slip),
      .eval_slip_syms(eval_slip_syms),
      .commit_hit    (commit_hit),
      .commit_period (cfg_if.cfg.pilot_period),
      .commit_groups (cfg_if.cfg.pilot_groups),
      .miss_limit_cfg(eval_cfg.miss_limit),
      .hdr_thresh    (eval_cfg.hdr_thresh),
      .frame_run     (ctl.frame_run),
      .shift_req     (shift.req),
      .shift_target  (shift.target),
      .shift_dir     (shift.dir),
      .shift_done    (shift.done),
      .shift_reject  (shift.reject),
      .map_valid     (map.valid),
      .map_target    (map.target),
      .map_hdr_sel   (map.hdr_sel),
      .map_pos       (map.pos),
      .blk_valid     (blk_valid),
      .blk_sf_start  (blk_sf_start),
      .blk_abort     (blk_abort),
      .blk_swap      (blk_swap),
      .blk_ref       (blk_ref),
      .blk_delay     (blk_delay),
      .frame_lock    (stat.frame_lock),
      .hdr_seen      (stat.frame_hdr_seen),
      .hdr_miss      (stat.frame_hdr_miss),
      .frame_loss    (stat.frame_loss),
      .frame_swap    (frame_swap),
      .frame_offset  (stat.frame_offset),
      .sf_valid      (stat.sf_valid),
      .sf_seq        (stat.sf_seq)
  );

  assign stat.frame_swap = frame_swap;

  // ===========================================================================
  // Output path
  // ===========================================================================
  logic [1:0] out_slip;
  seq_t       align_seq;
  logic       align_live;
  // Only the format of the rotator's set is used
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t       turn_cfg;
  logic       turn_cfg_applied;
  /* verilator lint_on UNUSEDSIGNAL */

  dl_frame_path u_path (
      .clk         (clk),
      .rst_n       (rst_n),
      .step        (in.step),
      .in_sb       (in.sb),
      .in_r        (in.r),
      .in_dec      (in.dec),
      .in_ksb      (in.ksb),
      .in_jump     (in.jump),
      .blk_valid   (blk_valid),
      .blk_sf_start(blk_sf_start),
      .blk_abort   (blk_abort),
      .blk_swap    (blk_swap),
      .blk_ref     (blk_ref),
      .blk_delay   (blk_delay),
      .align_seq   (align_seq),
      .align_live  (align_live),
      .turn_fmt    (turn_cfg.fmt),
      .out_sb      (out.sb),
      .out_valid   (out.valid),
      .out_sf_start(out.sf_start),
      .out_abort   (out.abort),
      .out_r       (out.r),
      .out_dec     (out.dec),
      .out_ksb     (out.ksb),
      .frame_rot   (stat.frame_rot),
      .slip        (out_slip)
  );

  // ===========================================================================
  // Configuration at the rotator
  // ===========================================================================
  // The target block takes the committed format as it enters the alignment
  // stage, so the rotator turns its decisions with the new mask.
  dl_cfg_stage #(
      .SAMPLE(1'b0)
  ) u_turn_cfg (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (in.step && align_live),
      .seq      (align_seq),
      .start_cnt(2'd0),
      .cfg_if   (cfg_if),
      .active   (turn_cfg),
      .applied  (turn_cfg_applied)
  );

  // ===========================================================================
  // Superframe start per output for the units ahead of the alignment
  // ===========================================================================
  // The earlier output starts blk_delay symbols before lane 0 of the later
  // output's start block.
  localparam int LANE_BITS = $clog2(S);

  logic [1:0][DLY_W-1:0] lead;

  always_comb begin
    for (int o = 0; o < 2; o++) lead[o] = (o != int'(blk_ref)) ? blk_delay : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sfs.start <= '0;
    end else begin
      for (int o = 0; o < 2; o++) begin
        sfs.start[o].back <= SF_BACK_W'((int'(lead[o]) + S - 1) >> LANE_BITS);
        sfs.start[o].lane <= SF_LANE_W'(DLY_W'(0) - lead[o]);
      end
    end
  end

  // Slips per polarization, X on the output that carries the X header
  assign stat.frame_cslip[0] = out_slip[frame_swap];
  assign stat.frame_cslip[1] = out_slip[!frame_swap];

endmodule
