// =============================================================================
// m41_frame.sv : dl_frame_ctl feeding the flag line of dl_frame_path
// =============================================================================

module m41_frame
  import dl_pkg::*;
#(
    localparam int S        = SYMBOLS,
    localparam int METRIC_W = 7,
    localparam int DLY_W    = 5
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         step,
    input  logic                                                         live,
    input  logic        [       1:0][      1:0][    S-1:0][METRIC_W-1:0] metric,
    input  seq_t                                                         eval_seq,
    input  logic                                                         eval_slip,
    input  logic        [SLIP_W-1:0]                                     eval_slip_syms,
    input  logic                                                         commit_hit,
    input  logic        [       7:0]                                     commit_period,
    input  logic        [       7:0]                                     commit_groups,
    input  logic        [       3:0]                                     miss_limit_cfg,
    input  logic        [       6:0]                                     hdr_thresh,
    input  logic                                                         frame_run,
    input  logic                                                         shift_done,
    input  logic                                                         shift_reject,
    input  blk_sb_t                                                      in_sb,
    input  sym_blk_t                                                     in_r,
    input  logic        [       1:0][    S-1:0][DEC_W-1:0]               in_dec,
    input  ksb_blk_t                                                     in_ksb,
    input  logic        [       1:0][    S-1:0]                          in_jump,
    input  fmt_e                                                         turn_fmt,
    output logic                                                         shift_req,
    output seq_t                                                         shift_target,
    output shift_e                                                       shift_dir,
    output logic                                                         map_valid,
    output seq_t                                                         map_target,
    output logic        [       1:0]                                     map_hdr_sel,
    output logic        [       1:0][POS_W-1:0]                          map_pos,
    output logic                                                         frame_lock,
    output logic                                                         hdr_seen,
    output logic                                                         hdr_miss,
    output logic                                                         frame_loss,
    output logic                                                         frame_swap,
    output logic signed [OFFS_W-1:0]                                     frame_offset,
    output logic                                                         sf_valid,
    output seq_t                                                         sf_seq,
    output logic                                                         out_valid,
    output logic                                                         out_sf_start,
    output logic                                                         out_abort
);

  // The harness starts from power-up, so booted forces the first reset
  logic booted = 1'b0;
  logic rst_int;

  assign rst_int = rst_n && booted;

  always_ff @(posedge clk) booted <= 1'b1;

  // ===========================================================================
  // Controller
  // ===========================================================================
  logic             blk_valid;
  logic             blk_sf_start;
  logic             blk_abort;
  logic             blk_swap;
  logic             blk_ref;
  logic [DLY_W-1:0] blk_delay;

  dl_frame_ctl u_ctl (
      .clk           (clk),
      .rst_n         (rst_int),
      .step          (step),
      .live          (live),
      .metric        (metric),
      .eval_seq      (eval_seq),
      .eval_slip     (eval_slip),
      .eval_slip_syms(eval_slip_syms),
      .commit_hit    (commit_hit),
      .commit_period (commit_period),
      .commit_groups (commit_groups),
      .miss_limit_cfg(miss_limit_cfg),
      .hdr_thresh    (hdr_thresh),
      .frame_run     (frame_run),
      .shift_req     (shift_req),
      .shift_target  (shift_target),
      .shift_dir     (shift_dir),
      .shift_done    (shift_done),
      .shift_reject  (shift_reject),
      .map_valid     (map_valid),
      .map_target    (map_target),
      .map_hdr_sel   (map_hdr_sel),
      .map_pos       (map_pos),
      .blk_valid     (blk_valid),
      .blk_sf_start  (blk_sf_start),
      .blk_abort     (blk_abort),
      .blk_swap      (blk_swap),
      .blk_ref       (blk_ref),
      .blk_delay     (blk_delay),
      .frame_lock    (frame_lock),
      .hdr_seen      (hdr_seen),
      .hdr_miss      (hdr_miss),
      .frame_loss    (frame_loss),
      .frame_swap    (frame_swap),
      .frame_offset  (frame_offset),
      .sf_valid      (sf_valid),
      .sf_seq        (sf_seq)
  );

  // ===========================================================================
  // Output path
  // ===========================================================================
  // dl_top drives search.step and in.step of dl_frame from copies of one
  // step register, so the controller and the path share one step here.
  dl_frame_path u_path (
      .clk         (clk),
      .rst_n       (rst_int),
      .step        (step),
      .in_sb       (in_sb),
      .in_r        (in_r),
      .in_dec      (in_dec),
      .in_ksb      (in_ksb),
      .in_jump     (in_jump),
      .blk_valid   (blk_valid),
      .blk_sf_start(blk_sf_start),
      .blk_abort   (blk_abort),
      .blk_swap    (blk_swap),
      .blk_ref     (blk_ref),
      .blk_delay   (blk_delay),
      .align_seq   (),
      .align_live  (),
      .turn_fmt    (turn_fmt),
      .out_sb      (),
      .out_valid   (out_valid),
      .out_sf_start(out_sf_start),
      .out_abort   (out_abort),
      .out_r       (),
      .out_dec     (),
      .out_ksb     (),
      .frame_rot   (),
      .slip        ()
  );

endmodule
