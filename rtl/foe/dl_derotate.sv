// =============================================================================
// dl_derotate.sv : pipelined rotation of one symbol by -phase
// =============================================================================

module dl_derotate
  import dl_pkg::*;
#(
    parameter  bit CLIP_STAGE = 1'b1,
    localparam int TRIG_W     = 12,
    localparam int FRAC       = 10
) (
    input  logic                     clk,
    input  logic                     step,
    input  sym_t                     sym_in,
    input  logic signed [TRIG_W-1:0] cos_in,
    input  logic signed [TRIG_W-1:0] sin_in,
    output sym_t                     sym_out
);

  localparam int PROD_W = SYM_W + TRIG_W + 1;
  localparam int SUM_W = PROD_W + 1;
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1 << (FRAC - 1));
  localparam logic signed [SUM_W-FRAC-1:0] SYM_MAX = (SUM_W - FRAC)'((1 << (SYM_W - 1)) - 1);
  localparam logic signed [SUM_W-FRAC-1:0] SYM_MIN = -(SUM_W - FRAC)'(1 << (SYM_W - 1));

  // ---------------------------------------------------------------------------
  // Stage 1: three products
  // ---------------------------------------------------------------------------
  // Three multiplies instead of four: with t = c*(re + im),
  // re*c + im*s = t - im*(c - s) and im*c - re*s = t - re*(c + s).
  logic signed [SYM_W:0] sym_sum;
  logic signed [TRIG_W:0] trig_diff;
  logic signed [TRIG_W:0] trig_sum;
  logic signed [PROD_W-1:0] common_q;
  logic signed [PROD_W-1:0] im_diff_q;
  logic signed [PROD_W-1:0] re_sum_q;

  assign sym_sum   = (SYM_W + 1)'(sym_in.re) + (SYM_W + 1)'(sym_in.im);
  assign trig_diff = (TRIG_W + 1)'(cos_in) - (TRIG_W + 1)'(sin_in);
  assign trig_sum  = (TRIG_W + 1)'(cos_in) + (TRIG_W + 1)'(sin_in);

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
      common_q  <= sym_sum * cos_in;
      im_diff_q <= sym_in.im * trig_diff;
      re_sum_q  <= sym_in.re * trig_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: rounded sums
  // ---------------------------------------------------------------------------
  logic signed [     SUM_W-1:0] re_sum;
  logic signed [     SUM_W-1:0] im_sum;
  logic signed [SUM_W-FRAC-1:0] re_round;
  logic signed [SUM_W-FRAC-1:0] im_round;

  assign re_sum   = SUM_W'(common_q) - SUM_W'(im_diff_q) + HALF;
  assign im_sum   = SUM_W'(common_q) - SUM_W'(re_sum_q) + HALF;
  assign re_round = (SUM_W - FRAC)'(re_sum >>> FRAC);
  assign im_round = (SUM_W - FRAC)'(im_sum >>> FRAC);

  // ---------------------------------------------------------------------------
  // Stage 3: saturation, or in stage 2 without CLIP_STAGE
  // ---------------------------------------------------------------------------
  function automatic logic signed [SYM_W-1:0] clip(input logic signed [SUM_W-FRAC-1:0] value);
    if (value > SYM_MAX) return SYM_W'(SYM_MAX);
    if (value < SYM_MIN) return SYM_W'(SYM_MIN);
    return SYM_W'(value);
  endfunction

  if (CLIP_STAGE) begin : g_clip_reg
    logic signed [SUM_W-FRAC-1:0] re_round_q;
    logic signed [SUM_W-FRAC-1:0] im_round_q;

    always_ff @(posedge step_clk) begin
      if (step || CLOCK_GATING) begin
        re_round_q <= re_round;
        im_round_q <= im_round;
      end
    end

    always_ff @(posedge step_clk) begin
      if (step || CLOCK_GATING) begin
        sym_out.re <= clip(re_round_q);
        sym_out.im <= clip(im_round_q);
      end
    end
  end else begin : g_clip_merged
    always_ff @(posedge step_clk) begin
      if (step || CLOCK_GATING) begin
        sym_out.re <= clip(re_round);
        sym_out.im <= clip(im_round);
      end
    end
  end

endmodule
