// =============================================================================
// m84_path.sv : dl_frame_path behind a void-after-reset source
// =============================================================================

module m84_path
  import dl_pkg::*;
#(
    localparam int S     = SYMBOLS,
    localparam int DLY_W = 5
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   step,
    input  blk_sb_t                                in_sb,
    input  sym_blk_t                               in_r,
    input  logic     [      1:0][S-1:0][DEC_W-1:0] in_dec,
    input  ksb_blk_t                               in_ksb,
    input  logic     [      1:0][S-1:0]            in_jump,
    input  logic                                   blk_valid,
    input  logic                                   blk_sf_start,
    input  logic                                   blk_abort,
    input  logic                                   blk_swap,
    input  logic                                   blk_ref,
    input  logic     [DLY_W-1:0]                   blk_delay,
    input  fmt_e                                   turn_fmt,
    output logic                                   align_live
);

  // The harness starts from power-up, so booted forces the first reset
  logic booted = 1'b0;
  logic rst_int;

  assign rst_int = rst_n && booted;

  always_ff @(posedge clk) booted <= 1'b1;

  // ===========================================================================
  // Source contract
  // ===========================================================================
  // dl_cpr leaves reset with dl_frame and clears sb in every stage, so its
  // first LAT_CPR blocks after a reset are void. The blocks shown during a
  // reset are left free.
  localparam int VOID_W = $clog2(LAT_CPR + 1);

  logic    [VOID_W-1:0] void_steps;
  blk_sb_t              source_sb;

  always_ff @(posedge clk) begin
    if (!rst_int) void_steps <= '0;
    else if (step && int'(void_steps) < LAT_CPR) void_steps <= void_steps + 1'b1;
  end

  always_comb begin
    source_sb = in_sb;
    if (rst_int && int'(void_steps) < LAT_CPR) source_sb.live = 1'b0;
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  dl_frame_path u_path (
      .clk         (clk),
      .rst_n       (rst_int),
      .step        (step),
      .in_sb       (source_sb),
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
      .align_live  (align_live),
      .turn_fmt    (turn_fmt),
      .out_sb      (),
      .out_valid   (),
      .out_sf_start(),
      .out_abort   (),
      .out_r       (),
      .out_dec     (),
      .out_ksb     (),
      .frame_rot   (),
      .slip        ()
  );

endmodule
