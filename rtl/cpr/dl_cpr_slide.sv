// =============================================================================
// dl_cpr_slide.sv : sliding window sums over symbol metrics
// =============================================================================

module dl_cpr_slide
  import dl_pkg::*;
#(
    parameter  int CHANNELS = 32,
    parameter  int VALUE_W  = 11,
    parameter  int SUM_W    = 17,
    localparam int HALF_W   = 6
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      step,
    input  logic [       1:0][SYMBOLS-1:0][CHANNELS-1:0][VALUE_W-1:0] value_in,
    input  logic                                                      live_in,
    input  logic [       1:0][SYMBOLS-1:0]                            start_in,
    input  logic [HALF_W-1:0]                                         half_in,
    output logic [       1:0][SYMBOLS-1:0][CHANNELS-1:0][  SUM_W-1:0] sum
);

  localparam int LA = CPR_LOOKAHEAD;
  localparam int HIST = 2 * LA + 1;
  localparam int CENTRE = LA * SYMBOLS;
  localparam int HALF_MIN = 4;
  localparam int HALF_MAX = 32;
  localparam int LEVELS = $clog2(SYMBOLS);

  typedef logic [SUM_W-1:0] acc_t;
  typedef acc_t [1:0][SYMBOLS-1:0][CHANNELS-1:0] lanes_t;

  // ===========================================================================
  // Live flags of the prefix stages
  // ===========================================================================
  logic [1:0] live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= '0;
    else if (step) live_q <= {live_q[0], live_in};
  end

  // ===========================================================================
  // Inclusive prefix by Sklansky levels
  // ===========================================================================
  // Levels 0 and 1 in the first stage, 2 and 3 in the second, the rest with
  // the running total in the third, so that no stage holds more than two adds.
  function automatic lanes_t prefix_levels(input lanes_t value, input int first, input int last);
    lanes_t result;
    result = value;
    for (int l = 0; l < LEVELS; l++) begin
      if (l >= first && l <= last) begin
        lanes_t next;
        next = result;
        for (int p = 0; p < 2; p++) begin
          for (int n = 0; n < SYMBOLS; n++) begin
            if (n[l]) begin
              for (int c = 0; c < CHANNELS; c++) begin
                next[p][n][c] = result[p][n][c] + result[p][((n>>l)<<l)-1][c];
              end
            end
          end
        end
        result = next;
      end
    end
    return result;
  endfunction

  lanes_t value_wide;
  lanes_t pre_q;
  lanes_t mid_q;
  lanes_t inc;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        for (int c = 0; c < CHANNELS; c++) value_wide[p][n][c] = SUM_W'(value_in[p][n][c]);
      end
    end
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
      pre_q <= prefix_levels(value_wide, 0, 1);
      mid_q <= prefix_levels(pre_q, 2, 3);
    end
  end

  // Segment starts along the prefix stages
  logic [1:0][SYMBOLS-1:0] start_pre_q;
  logic [1:0][SYMBOLS-1:0] start_mid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pre_q <= '0;
      start_mid_q <= '0;
    end else if (step) begin
      start_pre_q <= start_in;
      start_mid_q <= start_pre_q;
    end
  end

  assign inc = prefix_levels(mid_q, 4, LEVELS - 1);

  // ===========================================================================
  // Running sum before every symbol
  // ===========================================================================
  // The running totals wrap modulo 2^SUM_W. A window sum fits in SUM_W bits,
  // so the wrap cancels in the difference.
  acc_t [1:0][CHANNELS-1:0] run_q;
  // Packed, so each constant read below is a bit slice and not a memory port
  lanes_t [HIST-1:0] hist_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= '0;
    end else if (step && live_q[1]) begin
      for (int p = 0; p < 2; p++) begin
        for (int c = 0; c < CHANNELS; c++) run_q[p][c] <= run_q[p][c] + inc[p][SYMBOLS-1][c];
      end
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int p = 0; p < 2; p++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          hist_q[0][p][0][c] <= run_q[p][c];
          for (int n = 1; n < SYMBOLS; n++) begin
            hist_q[0][p][n][c] <= live_q[1] ? run_q[p][c] + inc[p][n-1][c] : run_q[p][c];
          end
        end
      end
      for (int b = 1; b < HIST; b++) hist_q[b] <= hist_q[b-1];
    end
  end

  // ===========================================================================
  // Segment start within reach of the centre block
  // ===========================================================================
  // Starts are at least 96 symbols apart, so at most one lies in the reach
  // of the windows of the centre block. Its position is found one step ahead
  // from the flags that the history takes next.
  localparam int FLAT = HIST * SYMBOLS;
  localparam int REACH_FIRST = CENTRE - HALF_MAX + 1;
  localparam int REACH_LAST = CENTRE + SYMBOLS - 1 + HALF_MAX;
  localparam int CUT_W = $clog2(FLAT);

  typedef logic [1:0][SYMBOLS-1:0] flags_t;

  flags_t [HIST-1:0] start_hist_q;
  logic   [     1:0] cut_any_q;
  logic   [CUT_W-1:0] cut_pos_q [2];

  function automatic logic start_flat(input flags_t [HIST-1:0] hist, input int p, input int k);
    return hist[HIST-1-k/SYMBOLS][p][k%SYMBOLS];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_hist_q <= '0;
      cut_any_q    <= '0;
      cut_pos_q    <= '{default: '0};
    end else if (step) begin
      flags_t [HIST-1:0] flags_next;
      flags_next[0] = start_mid_q;
      for (int b = 1; b < HIST; b++) flags_next[b] = start_hist_q[b-1];
      start_hist_q <= flags_next;
      for (int p = 0; p < 2; p++) begin
        logic             any;
        logic [CUT_W-1:0] pos;
        any = 1'b0;
        pos = '0;
        for (int k = REACH_FIRST; k <= REACH_LAST; k++) begin
          if (start_flat(flags_next, p, k)) begin
            any = 1'b1;
            pos = pos | CUT_W'(k);
          end
        end
        cut_any_q[p] <= any;
        cut_pos_q[p] <= pos;
      end
    end
  end

  // ===========================================================================
  // Window sums of the centre block
  // ===========================================================================
  logic [HALF_W-1:0] half_late;
  logic [HALF_W-1:0] half;

  dl_step_delay #(
      .WIDTH(HALF_W),
      .DEPTH(3 + LA),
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

  // The lead and lag values of all lanes are two windows of the history that
  // slide with the half window. Each is cut out by one shared log shifter per
  // channel rather than by a separate index mux per lane.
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

  // Oldest block first
  function automatic acc_t flat(input int p, input int k, input int c);
    return hist_q[HIST-1-k/SYMBOLS][p][k%SYMBOLS][c];
  endfunction

  logic [SHIFT_W-1:0] lead_shift;
  logic [SHIFT_W-1:0] lag_shift;
  seg_t               lead       [2][CHANNELS];
  seg_t               lag        [2][CHANNELS];

  assign lead_shift = SHIFT_W'(half - HALF_W'(HALF_MIN));
  assign lag_shift  = SHIFT_W'(HALF_W'(HALF_MAX) - half);

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        seg_t cut_lead;
        seg_t cut_lag;
        for (int i = 0; i < SEG; i++) begin
          cut_lead[i] = flat(p, LEAD_BASE + i, c);
          cut_lag[i]  = flat(p, LAG_BASE + i, c);
        end
        lead[p][c] = slide(cut_lead, lead_shift);
        lag[p][c]  = slide(cut_lag, lag_shift);
      end
    end
  end

  // Running sum up to the segment start, by the flags themselves
  acc_t [1:0][CHANNELS-1:0] cut_sum;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        cut_sum[p][c] = '0;
        for (int k = REACH_FIRST; k <= REACH_LAST; k++) begin
          if (start_flat(start_hist_q, p, k)) cut_sum[p][c] = cut_sum[p][c] | flat(p, k, c);
        end
      end
    end
  end

  // A window that reaches over the start ends there
  logic [1:0][SYMBOLS-1:0] cut_lead;
  logic [1:0][SYMBOLS-1:0] cut_lag;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        logic [CUT_W:0] centre;
        logic [CUT_W:0] pos;
        centre = (CUT_W + 1)'(CENTRE + n);
        pos = (CUT_W + 1)'(cut_pos_q[p]);
        cut_lead[p][n] = cut_any_q[p] && (pos > centre) && (pos < centre + (CUT_W + 1)'(half));
        cut_lag[p][n] = cut_any_q[p] && (pos <= centre) && (pos + (CUT_W + 1)'(half) > centre);
      end
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          for (int c = 0; c < CHANNELS; c++) begin
            sum[p][n][c] <= (cut_lead[p][n] ? cut_sum[p][c] : lead[p][c][n]) -
                (cut_lag[p][n] ? cut_sum[p][c] : lag[p][c][n]);
          end
        end
      end
    end
  end

endmodule
