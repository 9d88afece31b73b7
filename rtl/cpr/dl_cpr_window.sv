// =============================================================================
// dl_cpr_window.sv : fourth powers and sliding window sums
// =============================================================================

module dl_cpr_window
  import dl_pkg::*;
#(
    localparam int WS_W   = 27,
    localparam int HALF_W = 6
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     step,
    input  sym_blk_t                 sym_in,
    input  logic                     live_in,
    input  logic        [HALF_W-1:0] half_in,
    output logic signed [  WS_W-1:0] sum_re [2][SYMBOLS],
    output logic signed [  WS_W-1:0] sum_im [2][SYMBOLS]
);

  localparam int SQ_W = 2 * SYM_W;
  localparam int S_W = 16;
  localparam int S_SH = 5;
  localparam int P_W = 2 * S_W;
  localparam int V_W = 21;
  localparam int V_SH = 10;

  // ===========================================================================
  // Stages 2 to 5: fourth power by two complex squares
  // ===========================================================================
  // A complex square takes two multiplies, the real part as (a + b)(a - b).
  // The sum and difference for the second square are registered with it.
  logic signed [SQ_W-1:0] xdd_q  [2][SYMBOLS];
  logic signed [SQ_W-1:0] xri_q  [2][SYMBOLS];
  logic signed [ S_W-1:0] sre_q  [2][SYMBOLS];
  logic signed [ S_W-1:0] sim_q  [2][SYMBOLS];
  logic signed [ S_W-1:0] ssum_q [2][SYMBOLS];
  logic signed [ S_W-1:0] sdiff_q[2][SYMBOLS];
  logic signed [ P_W-1:0] sdd_q  [2][SYMBOLS];
  logic signed [ P_W-1:0] sri_q  [2][SYMBOLS];
  logic signed [ V_W-1:0] vre_q  [2][SYMBOLS];
  logic signed [ V_W-1:0] vim_q  [2][SYMBOLS];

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
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          logic signed [SYM_W:0] plus;
          logic signed [SYM_W:0] minus;
          plus  = (SYM_W + 1)'(sym_in[p][n].re) + (SYM_W + 1)'(sym_in[p][n].im);
          minus = (SYM_W + 1)'(sym_in[p][n].re) - (SYM_W + 1)'(sym_in[p][n].im);
          xdd_q[p][n] <= SQ_W'(plus * minus);
          xri_q[p][n] <= sym_in[p][n].re * sym_in[p][n].im;
        end
      end
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          logic signed [SQ_W+1:0] re_wide;
          logic signed [SQ_W+1:0] im_wide;
          logic signed [ S_W-1:0] re_round;
          logic signed [ S_W-1:0] im_round;
          re_wide  = (SQ_W + 2)'(xdd_q[p][n]) + (SQ_W + 2)'(1 << (S_SH - 1));
          im_wide  = ((SQ_W + 2)'(xri_q[p][n]) <<< 1) + (SQ_W + 2)'(1 << (S_SH - 1));
          re_round = S_W'(re_wide >>> S_SH);
          im_round = S_W'(im_wide >>> S_SH);
          sre_q[p][n]   <= re_round;
          sim_q[p][n]   <= im_round;
          ssum_q[p][n]  <= re_round + im_round;
          sdiff_q[p][n] <= re_round - im_round;
        end
      end
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          sdd_q[p][n] <= ssum_q[p][n] * sdiff_q[p][n];
          sri_q[p][n] <= sre_q[p][n] * sim_q[p][n];
        end
      end
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          logic signed [P_W+1:0] re_wide;
          logic signed [P_W+1:0] im_wide;
          re_wide = (P_W + 2)'(sdd_q[p][n]) + (P_W + 2)'(1 << (V_SH - 1));
          im_wide = ((P_W + 2)'(sri_q[p][n]) <<< 1) + (P_W + 2)'(1 << (V_SH - 1));
          vre_q[p][n] <= V_W'(re_wide >>> V_SH);
          vim_q[p][n] <= V_W'(im_wide >>> V_SH);
        end
      end
    end
  end

  // ===========================================================================
  // Stages 6 to 9+LA: running sums and window of the shared slide
  // ===========================================================================
  // The live flag and the half window are delayed four steps to meet the
  // fourth power of their block.
  logic [       3:0]                             live_q;
  logic [HALF_W-1:0]                             half_q;
  logic [       1:0][SYMBOLS-1:0][1:0][WS_W-1:0] power;
  logic [       1:0][SYMBOLS-1:0][1:0][WS_W-1:0] window;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= '0;
    else if (step) live_q <= {live_q[2:0], live_in};
  end

  dl_step_delay #(
      .WIDTH(HALF_W),
      .DEPTH(4),
      .CLEAR(1'b1)
  ) u_half_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (half_in),
      .dout (half_q)
  );

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        power[p][n][0] = WS_W'(vre_q[p][n]);
        power[p][n][1] = WS_W'(vim_q[p][n]);
      end
    end
  end

  dl_cpr_slide #(
      .CHANNELS(2),
      .VALUE_W (WS_W),
      .SUM_W   (WS_W)
  ) u_slide (
      .clk     (clk),
      .rst_n   (rst_n),
      .step    (step),
      .value_in(power),
      .live_in (live_q[3]),
      .start_in('0),
      .half_in (half_q),
      .sum     (window)
  );

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        sum_re[p][n] = signed'(window[p][n][0]);
        sum_im[p][n] = signed'(window[p][n][1]);
      end
    end
  end

endmodule
