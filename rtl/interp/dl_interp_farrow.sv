// =============================================================================
// dl_interp_farrow.sv : six-tap Farrow interpolator with compacted lanes
// =============================================================================

module dl_interp_farrow
  import dl_pkg::*;
  import dl_interp_kernel_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 step,
    input  smp_blk_t                             in_data,
    input  logic     [    CNT_W-1:0]             nco_count,
    input  logic                                 nco_on_time,
    input  logic     [ITP_LANES-1:0][BASE_W-1:0] nco_base,
    input  logic     [ITP_LANES-1:0][  MU_W-1:0] nco_mu,
    output logic     [    CNT_W-1:0]             itp_count,
    output logic                                 itp_on_time,
    output itp_blk_t                             itp_data
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================
  localparam int HISTORY = KERNEL_TAPS - 1;
  localparam int CENTER = 2;
  localparam int PAIRS = KERNEL_TAPS / 2;
  localparam int ODD_BRANCHES = KERNEL_BRANCHES - 1;
  // Branch and Horner words hold the largest value over the sample range with
  // the taps of dl_interp_kernel_pkg, so a new table must be checked here.
  localparam int B_W = SMP_W + 8;
  localparam int PART_W = B_W;
  localparam int A2_W = SMP_W + 9;
  localparam int A1_W = SMP_W + 8;
  localparam int Y_W = SMP_W + 1;
  localparam int SUM_W = A2_W + MU_W + 2;
  localparam int RAILS = 4;
  localparam int Y_SHIFT = MU_W + KERNEL_FRAC;

  if (WIN_LEN != LANES + HISTORY) begin : g_window_check
    $error("dl_interp_farrow: WIN_LEN is %0d, the kernel needs %0d", WIN_LEN, LANES + HISTORY);
  end

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [B_W-1:0] branch_value_t;
  typedef logic signed [SMP_W-1:0] rail_t;

  // Partial sums of branches 1 to 3 and the center sample as branch 0
  typedef struct packed {
    part_t [ODD_BRANCHES-1:0][PAIRS-1:0] part;
    rail_t                               center;
  } partial_t;

  typedef struct packed {
    branch_value_t b3;
    branch_value_t b2;
    branch_value_t b1;
    rail_t         b0;
  } branch_t;

  // Rail r of a sample: 0 and 1 are re and im of pol 0, 2 and 3 of pol 1
  function automatic rail_t rail_of(input smp_t sample, input int rail);
    return (rail % 2 == 0) ? sample.re : sample.im;
  endfunction

  localparam logic signed [Y_W-1:0] Y_MAX = Y_W'((1 << (SMP_W - 1)) - 1);
  localparam logic signed [Y_W-1:0] Y_MIN = -Y_W'(1 << (SMP_W - 1));
  localparam logic signed [SUM_W-1:0] HALF_MU = SUM_W'(1 << (MU_W - 1));
  localparam logic signed [SUM_W-1:0] HALF_Y = SUM_W'(1 << (Y_SHIFT - 1));

  function automatic rail_t saturate(input logic signed [Y_W-1:0] value);
    if (value > Y_MAX) return rail_t'(Y_MAX);
    if (value < Y_MIN) return rail_t'(Y_MIN);
    return rail_t'(value);
  endfunction

  // Constant products of one tap pair, reduced to shifts and adds
  function automatic part_t pair_sum(input kernel_coef_t first_coef,
                                     input kernel_coef_t second_coef, input rail_t first,
                                     input rail_t second);
    part_t first_term;
    part_t second_term;
    first_term  = part_t'(first) * part_t'(first_coef);
    second_term = part_t'(second) * part_t'(second_coef);
    return first_term + second_term;
  endfunction

  // ===========================================================================
  // Stage 1: history and tap pairs
  // ===========================================================================
  smp_t     [          1:0][HISTORY-1:0] history;
  smp_t     [          1:0][WIN_LEN-1:0] window;
  partial_t [    RAILS-1:0][  LANES-1:0] partial_s1;
  logic     [    CNT_W-1:0]              count_s1;
  logic                                  on_time_s1;
  logic     [ITP_LANES-1:0][   MU_W-1:0] mu_s1;

  always_comb begin
    for (int pol = 0; pol < 2; pol++) begin
      for (int i = 0; i < WIN_LEN; i++) begin
        window[pol][i] = (i < HISTORY) ? history[pol][i] : in_data[pol][i-HISTORY];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history <= '0;
    end else if (step) begin
      for (int pol = 0; pol < 2; pol++) begin
        for (int i = 0; i < HISTORY; i++) begin
          history[pol][i] <= in_data[pol][LANES-HISTORY+i];
        end
      end
    end
  end

  // The filter stages load on the step, so their clock is gated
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
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int p = 0; p < LANES; p++) begin
          partial_s1[rail][p].center <= rail_of(window[rail/2][p+CENTER], rail);
          for (int branch = 1; branch < KERNEL_BRANCHES; branch++) begin
            for (int pair = 0; pair < PAIRS; pair++) begin
              partial_s1[rail][p].part[branch-1][pair] <= pair_sum(
                  KERNEL_COEF[branch][2*pair],
                  KERNEL_COEF[branch][2*pair+1],
                  rail_of(
                      window[rail/2][p+2*pair], rail
                  ),
                  rail_of(
                      window[rail/2][p+2*pair+1], rail)
              );
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_s1   <= '0;
      on_time_s1 <= 1'b0;
    end else if (step) begin
      count_s1   <= nco_count;
      on_time_s1 <= nco_on_time;
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) mu_s1 <= nco_mu;
  end

  // ===========================================================================
  // Stage 2: branch sums and lane select
  // ===========================================================================
  branch_t [    RAILS-1:0][    LANES-1:0] branch_sum;
  branch_t [    RAILS-1:0][ITP_LANES-1:0] select_s2;
  logic    [    CNT_W-1:0]                count_s2;
  logic                                   on_time_s2;
  logic    [ITP_LANES-1:0][     MU_W-1:0] mu_s2;

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int p = 0; p < LANES; p++) begin
        branch_sum[rail][p].b0 = partial_s1[rail][p].center;
        branch_sum[rail][p].b1 = partial_s1[rail][p].part[0][0] + partial_s1[rail][p].part[0][1] +
            partial_s1[rail][p].part[0][2];
        branch_sum[rail][p].b2 = partial_s1[rail][p].part[1][0] + partial_s1[rail][p].part[1][1] +
            partial_s1[rail][p].part[1][2];
        branch_sum[rail][p].b3 = partial_s1[rail][p].part[2][0] + partial_s1[rail][p].part[2][1] +
            partial_s1[rail][p].part[2][2];
      end
    end
  end

  // The base is decoded one-hot in stage 1, so the AND-OR select behind the
  // adders of stage 2 stays shallow. A base outside the lane's range matches
  // no bit and gives zero branches.
  for (genvar m = 0; m < ITP_LANES; m++) begin : g_select
    localparam int LOW_RAW = (m > 0) ? m - 1 : 0;
    localparam int HIGH_RAW = m + m / 4 + 2;
    localparam int LOW = (LOW_RAW < LANES - 1) ? LOW_RAW : LANES - 1;
    localparam int HIGH = (HIGH_RAW < LANES - 1) ? HIGH_RAW : LANES - 1;

    logic    [HIGH-LOW:0] pick_s1;
    branch_t [ RAILS-1:0] picked;

    always_ff @(posedge step_clk) begin
      if (step || CLOCK_GATING) begin
        for (int p = LOW; p <= HIGH; p++) pick_s1[p-LOW] <= nco_base[m] == BASE_W'(p);
      end
    end

    always_comb begin
      picked = '0;
      for (int p = LOW; p <= HIGH; p++) begin
        for (int rail = 0; rail < RAILS; rail++) begin
          picked[rail] = picked[rail] | (branch_sum[rail][p] & {$bits(branch_t) {pick_s1[p-LOW]}});
        end
      end
    end

    always_ff @(posedge step_clk) begin
      if (step || CLOCK_GATING) begin
        for (int rail = 0; rail < RAILS; rail++) select_s2[rail][m] <= picked[rail];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_s2   <= '0;
      on_time_s2 <= 1'b0;
    end else if (step) begin
      count_s2   <= count_s1;
      on_time_s2 <= on_time_s1;
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) mu_s2 <= mu_s1;
  end

  // ===========================================================================
  // Stages 3 to 5: Horner evaluation in mu
  // ===========================================================================
  logic signed [    RAILS-1:0][ITP_LANES-1:0][ A2_W-1:0] a2_s3;
  logic signed [    RAILS-1:0][ITP_LANES-1:0][ A1_W-1:0] a1_s4;
  logic signed [    RAILS-1:0][ITP_LANES-1:0][  Y_W-1:0] y_s5;
  logic signed [    RAILS-1:0][ITP_LANES-1:0][  B_W-1:0] b1_s3;
  logic signed [    RAILS-1:0][ITP_LANES-1:0][SMP_W-1:0] b0_s3;
  logic signed [    RAILS-1:0][ITP_LANES-1:0][SMP_W-1:0] b0_s4;
  logic        [ITP_LANES-1:0][     MU_W-1:0]            mu_s3;
  logic        [ITP_LANES-1:0][     MU_W-1:0]            mu_s4;
  logic        [    CNT_W-1:0]                           count_s3;
  logic        [    CNT_W-1:0]                           count_s4;
  logic        [    CNT_W-1:0]                           count_s5;
  logic                                                  on_time_s3;
  logic                                                  on_time_s4;
  logic                                                  on_time_s5;

  // Each step is one multiply with its addend and rounding constant in the
  // same tree, so the rounding happens once per step.
  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        for (int m = 0; m < ITP_LANES; m++) begin
          logic signed [SUM_W-1:0] mu_signed, sum3, sum4, sum5;

          mu_signed = SUM_W'($signed({1'b0, mu_s2[m]}));
          sum3 = (SUM_W'($signed(select_s2[rail][m].b2)) <<< MU_W) +
              SUM_W'($signed(select_s2[rail][m].b3)) * mu_signed + HALF_MU;
          a2_s3[rail][m] <= A2_W'(sum3 >>> MU_W);
          b1_s3[rail][m] <= select_s2[rail][m].b1;
          b0_s3[rail][m] <= select_s2[rail][m].b0;

          mu_signed = SUM_W'($signed({1'b0, mu_s3[m]}));
          sum4 = (SUM_W'($signed(b1_s3[rail][m])) <<< MU_W) +
              SUM_W'($signed(a2_s3[rail][m])) * mu_signed + HALF_MU;
          a1_s4[rail][m] <= A1_W'(sum4 >>> MU_W);
          b0_s4[rail][m] <= b0_s3[rail][m];

          mu_signed = SUM_W'($signed({1'b0, mu_s4[m]}));
          sum5 = (SUM_W'($signed(b0_s4[rail][m])) <<< Y_SHIFT) +
              SUM_W'($signed(a1_s4[rail][m])) * mu_signed + HALF_Y;
          y_s5[rail][m] <= Y_W'(sum5 >>> Y_SHIFT);
        end
      end
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      mu_s3 <= mu_s2;
      mu_s4 <= mu_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_s3   <= '0;
      count_s4   <= '0;
      count_s5   <= '0;
      on_time_s3 <= 1'b0;
      on_time_s4 <= 1'b0;
      on_time_s5 <= 1'b0;
    end else if (step) begin
      count_s3   <= count_s2;
      count_s4   <= count_s3;
      count_s5   <= count_s4;
      on_time_s3 <= on_time_s2;
      on_time_s4 <= on_time_s3;
      on_time_s5 <= on_time_s4;
    end
  end

  // ===========================================================================
  // Stage 6: saturation and lane mask
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      itp_count   <= '0;
      itp_on_time <= 1'b0;
      itp_data    <= '0;
    end else if (step) begin
      itp_count   <= count_s5;
      itp_on_time <= on_time_s5;
      for (int m = 0; m < ITP_LANES; m++) begin
        for (int pol = 0; pol < 2; pol++) begin
          if (CNT_W'(m) < count_s5) begin
            itp_data[pol][m].re <= saturate($signed(y_s5[2*pol][m]));
            itp_data[pol][m].im <= saturate($signed(y_s5[2*pol+1][m]));
          end else begin
            itp_data[pol][m] <= '0;
          end
        end
      end
    end
  end

endmodule
