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
  localparam int LA = CPR_LOOKAHEAD;
  localparam int HIST = 2 * LA + 1;
  localparam int SPAN = HIST * SYMBOLS;
  localparam int CENTRE = LA * SYMBOLS;
  localparam int HALF_MIN = 4;
  localparam int HALF_MAX = 32;

  typedef logic signed [WS_W-1:0] acc_t;

  // ===========================================================================
  // Void blocks do not move the running sum
  // ===========================================================================
  logic [5:0] live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= '0;
    else if (step) live_q <= {live_q[4:0], live_in};
  end

  // ===========================================================================
  // Stages 2 to 5: fourth power by two complex squares
  // ===========================================================================
  // A complex square takes two multiplies, the real part as (a + b)(a - b).
  // The sum and difference for the second square are registered with it.
  logic signed [SQ_W+1:0] xdd_q[2][SYMBOLS];
  logic signed [SQ_W-1:0] xri_q[2][SYMBOLS];
  logic signed [ S_W-1:0] sre_q[2][SYMBOLS];
  logic signed [ S_W-1:0] sim_q[2][SYMBOLS];
  logic signed [   S_W:0] ssum_q[2][SYMBOLS];
  logic signed [   S_W:0] sdiff_q[2][SYMBOLS];
  logic signed [P_W+1:0] sdd_q[2][SYMBOLS];
  logic signed [ P_W-1:0] sri_q[2][SYMBOLS];
  logic signed [ V_W-1:0] vre_q[2][SYMBOLS];
  logic signed [ V_W-1:0] vim_q[2][SYMBOLS];

  always_ff @(posedge clk) begin
    if (step) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          logic signed [SYM_W:0] plus;
          logic signed [SYM_W:0] minus;
          plus  = (SYM_W + 1)'(sym_in[p][n].re) + (SYM_W + 1)'(sym_in[p][n].im);
          minus = (SYM_W + 1)'(sym_in[p][n].re) - (SYM_W + 1)'(sym_in[p][n].im);
          xdd_q[p][n] <= plus * minus;
          xri_q[p][n] <= sym_in[p][n].re * sym_in[p][n].im;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          logic signed [SQ_W+1:0] re_wide;
          logic signed [SQ_W+1:0] im_wide;
          logic signed [ S_W-1:0] re_round;
          logic signed [ S_W-1:0] im_round;
          re_wide  = xdd_q[p][n] + (SQ_W + 2)'(1 << (S_SH - 1));
          im_wide  = ((SQ_W + 2)'(xri_q[p][n]) <<< 1) + (SQ_W + 2)'(1 << (S_SH - 1));
          re_round = S_W'(re_wide >>> S_SH);
          im_round = S_W'(im_wide >>> S_SH);
          sre_q[p][n]   <= re_round;
          sim_q[p][n]   <= im_round;
          ssum_q[p][n]  <= (S_W + 1)'(re_round) + (S_W + 1)'(im_round);
          sdiff_q[p][n] <= (S_W + 1)'(re_round) - (S_W + 1)'(im_round);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          sdd_q[p][n] <= ssum_q[p][n] * sdiff_q[p][n];
          sri_q[p][n] <= sre_q[p][n] * sim_q[p][n];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          logic signed [P_W+1:0] re_wide;
          logic signed [P_W+1:0] im_wide;
          re_wide = sdd_q[p][n] + (P_W + 2)'(1 << (V_SH - 1));
          im_wide = ((P_W + 2)'(sri_q[p][n]) <<< 1) + (P_W + 2)'(1 << (V_SH - 1));
          vre_q[p][n] <= V_W'(re_wide >>> V_SH);
          vim_q[p][n] <= V_W'(im_wide >>> V_SH);
        end
      end
    end
  end

  // ===========================================================================
  // Stages 6 to 8: inclusive prefix by Sklansky levels
  // ===========================================================================
  // Levels 0 and 1 in stage 6, levels 2 and 3 in stage 7, level 4 with the
  // running total in stage 8, so that no stage holds more than two adds.
  localparam int LEVELS = $clog2(SYMBOLS);

  typedef acc_t lanes_t[2][SYMBOLS];

  function automatic lanes_t prefix_levels(input lanes_t value, input int first, input int last);
    lanes_t result;
    result = value;
    for (int l = 0; l < LEVELS; l++) begin
      if (l >= first && l <= last) begin
        lanes_t next;
        next = result;
        for (int p = 0; p < 2; p++) begin
          for (int n = 0; n < SYMBOLS; n++) begin
            if (n[l]) next[p][n] = result[p][n] + result[p][((n>>l)<<l)-1];
          end
        end
        result = next;
      end
    end
    return result;
  endfunction

  lanes_t v_re_wide;
  lanes_t v_im_wide;
  lanes_t pre_re_q;
  lanes_t pre_im_q;
  lanes_t mid_re_q;
  lanes_t mid_im_q;
  lanes_t inc_re;
  lanes_t inc_im;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        v_re_wide[p][n] = WS_W'(vre_q[p][n]);
        v_im_wide[p][n] = WS_W'(vim_q[p][n]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      pre_re_q <= prefix_levels(v_re_wide, 0, 1);
      pre_im_q <= prefix_levels(v_im_wide, 0, 1);
      mid_re_q <= prefix_levels(pre_re_q, 2, 3);
      mid_im_q <= prefix_levels(pre_im_q, 2, 3);
    end
  end

  assign inc_re = prefix_levels(mid_re_q, 4, LEVELS - 1);
  assign inc_im = prefix_levels(mid_im_q, 4, LEVELS - 1);

  // ===========================================================================
  // Stage 8: running sum before every symbol
  // ===========================================================================
  // The running total wraps modulo 2^WS_W. Window sums are differences of two
  // running values and fit in WS_W bits, so the wrap cancels.
  acc_t run_re_q[2];
  acc_t run_im_q[2];
  acc_t [HIST-1:0][1:0][SYMBOLS-1:0] hist_re_q;
  acc_t [HIST-1:0][1:0][SYMBOLS-1:0] hist_im_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_re_q <= '{default: '0};
      run_im_q <= '{default: '0};
    end else if (step && live_q[5]) begin
      for (int p = 0; p < 2; p++) begin
        run_re_q[p] <= run_re_q[p] + inc_re[p][SYMBOLS-1];
        run_im_q[p] <= run_im_q[p] + inc_im[p][SYMBOLS-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      for (int p = 0; p < 2; p++) begin
        hist_re_q[0][p][0] <= run_re_q[p];
        hist_im_q[0][p][0] <= run_im_q[p];
        for (int n = 1; n < SYMBOLS; n++) begin
          hist_re_q[0][p][n] <= live_q[5] ? run_re_q[p] + inc_re[p][n-1] : run_re_q[p];
          hist_im_q[0][p][n] <= live_q[5] ? run_im_q[p] + inc_im[p][n-1] : run_im_q[p];
        end
      end
      for (int b = 1; b < HIST; b++) begin
        hist_re_q[b] <= hist_re_q[b-1];
        hist_im_q[b] <= hist_im_q[b-1];
      end
    end
  end

  // ===========================================================================
  // Stage 9+LA: window sums of the centre block
  // ===========================================================================
  logic [HALF_W-1:0] half_late;
  logic [HALF_W-1:0] half;
  acc_t [1:0][SPAN-1:0] flat_re;
  acc_t [1:0][SPAN-1:0] flat_im;

  dl_step_delay #(
      .WIDTH(HALF_W),
      .DEPTH(7 + LA),
      .CLEAR(1'b1)
  ) u_half_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (half_in),
      .dout (half_late)
  );

  assign half = (half_late < HALF_W'(HALF_MIN)) ? HALF_W'(HALF_MIN) :
                (half_late > HALF_W'(HALF_MAX)) ? HALF_W'(HALF_MAX) : half_late;

  // Oldest block first
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < SPAN; k++) begin
        flat_re[p][k] = hist_re_q[HIST-1-k/SYMBOLS][p][k%SYMBOLS];
        flat_im[p][k] = hist_im_q[HIST-1-k/SYMBOLS][p][k%SYMBOLS];
      end
    end
  end

  // The lead and lag values of all lanes are two windows of the history that
  // slide with the half window. Each is cut out by one shared log shifter
  // rather than by a separate index mux per lane.
  localparam int RANGE = HALF_MAX - HALF_MIN;
  localparam int SHIFT_W = $clog2(RANGE + 1);
  localparam int SEG = SYMBOLS + RANGE;
  localparam int LEAD_BASE = CENTRE + HALF_MIN;
  localparam int LAG_BASE = CENTRE - HALF_MAX;

  typedef acc_t [SEG-1:0] seg_t;

  function automatic seg_t slide(input seg_t value, input logic [SHIFT_W-1:0] amount);
    seg_t result;
    result = value;
    for (int k = 0; k < SHIFT_W; k++) begin
      if (amount[k]) begin
        for (int i = 0; i < SEG; i++) result[i] = (i + (1 << k) < SEG) ? result[i+(1<<k)] : '0;
      end
    end
    return result;
  endfunction

  logic [SHIFT_W-1:0] lead_shift;
  logic [SHIFT_W-1:0] lag_shift;
  seg_t               lead_re    [2];
  seg_t               lead_im    [2];
  seg_t               lag_re     [2];
  seg_t               lag_im     [2];

  assign lead_shift = SHIFT_W'(half - HALF_W'(HALF_MIN));
  assign lag_shift  = SHIFT_W'(HALF_W'(HALF_MAX) - half);

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      seg_t cut_lead_re;
      seg_t cut_lead_im;
      seg_t cut_lag_re;
      seg_t cut_lag_im;
      for (int i = 0; i < SEG; i++) begin
        cut_lead_re[i] = flat_re[p][LEAD_BASE+i];
        cut_lead_im[i] = flat_im[p][LEAD_BASE+i];
        cut_lag_re[i]  = flat_re[p][LAG_BASE+i];
        cut_lag_im[i]  = flat_im[p][LAG_BASE+i];
      end
      lead_re[p] = slide(cut_lead_re, lead_shift);
      lead_im[p] = slide(cut_lead_im, lead_shift);
      lag_re[p]  = slide(cut_lag_re, lag_shift);
      lag_im[p]  = slide(cut_lag_im, lag_shift);
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          sum_re[p][n] <= lead_re[p][n] - lag_re[p][n];
          sum_im[p][n] <= lead_im[p][n] - lag_im[p][n];
        end
      end
    end
  end

endmodule
