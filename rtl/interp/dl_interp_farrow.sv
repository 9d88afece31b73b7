// =============================================================================
// dl_interp_farrow.sv : cubic Farrow interpolator with compacted lanes
// =============================================================================

module dl_interp_farrow
  import dl_pkg::*;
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
  localparam int HISTORY = 3;
  localparam int GUARD = 4;
  localparam int B1_W = SMP_W + 1;
  localparam int B2_W = SMP_W + 4;
  localparam int B3_W = SMP_W + 3;
  // The Horner words hold the largest value over the sample range, which is
  // far below the product width, so the multipliers stay narrow.
  localparam int A2_W = SMP_W + 8;
  localparam int A1_W = SMP_W + 7;
  localparam int Y_W = SMP_W + 1;
  localparam int SUM_W = A2_W + MU_W + 2;
  localparam int RAILS = 4;

  typedef struct packed {
    logic signed [B3_W-1:0]  b3;
    logic signed [B2_W-1:0]  b2;
    logic signed [B1_W-1:0]  b1;
    logic signed [SMP_W-1:0] b0;
  } branch_t;

  typedef logic signed [SMP_W-1:0] rail_t;

  // Rail r of a sample: 0 and 1 are re and im of pol 0, 2 and 3 of pol 1
  function automatic rail_t rail_of(input smp_t sample, input int rail);
    return (rail % 2 == 0) ? sample.re : sample.im;
  endfunction

  localparam logic signed [Y_W-1:0] Y_MAX = Y_W'((1 << (SMP_W - 1)) - 1);
  localparam logic signed [Y_W-1:0] Y_MIN = -Y_W'(1 << (SMP_W - 1));
  localparam logic signed [SUM_W-1:0] HALF_MU = SUM_W'(1 << (MU_W - 1));
  localparam logic signed [SUM_W-1:0] HALF_Y = SUM_W'(1 << (GUARD + MU_W));

  function automatic rail_t saturate(input logic signed [Y_W-1:0] value);
    if (value > Y_MAX) return rail_t'(Y_MAX);
    if (value < Y_MIN) return rail_t'(Y_MIN);
    return rail_t'(value);
  endfunction

  // ===========================================================================
  // Stage 1: history and branches
  // ===========================================================================
  smp_t    [          1:0][HISTORY-1:0] history;
  smp_t    [          1:0][WIN_LEN-1:0] window;
  branch_t [    RAILS-1:0][  LANES-1:0] branch_s1;
  logic    [    CNT_W-1:0]              count_s1;
  logic                                 on_time_s1;
  logic    [ITP_LANES-1:0][ BASE_W-1:0] base_s1;
  logic    [ITP_LANES-1:0][   MU_W-1:0] mu_s1;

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
          logic signed [B2_W-1:0] a, b, c, d;
          a = B2_W'(rail_of(window[rail/2][p], rail));
          b = B2_W'(rail_of(window[rail/2][p+1], rail));
          c = B2_W'(rail_of(window[rail/2][p+2], rail));
          d = B2_W'(rail_of(window[rail/2][p+3], rail));
          branch_s1[rail][p].b0 <= SMP_W'(b);
          branch_s1[rail][p].b1 <= B1_W'(c - a);
          branch_s1[rail][p].b2 <= (a <<< 1) + (c <<< 2) - ((b <<< 2) + b + d);
          branch_s1[rail][p].b3 <= B3_W'((b - c) + ((b - c) <<< 1) + (d - a));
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
    if (step || CLOCK_GATING) begin
      base_s1 <= nco_base;
      mu_s1   <= nco_mu;
    end
  end

  // ===========================================================================
  // Stage 2: lane select
  // ===========================================================================
  branch_t [    RAILS-1:0][ITP_LANES-1:0] select_s2;
  logic    [    CNT_W-1:0]                count_s2;
  logic                                   on_time_s2;
  logic    [ITP_LANES-1:0][     MU_W-1:0] mu_s2;

  for (genvar m = 0; m < ITP_LANES; m++) begin : g_select
    localparam int LOW_RAW = (m > 0) ? m - 1 : 0;
    localparam int HIGH_RAW = m + m / 4 + 2;
    localparam int LOW = (LOW_RAW < LANES - 1) ? LOW_RAW : LANES - 1;
    localparam int HIGH = (HIGH_RAW < LANES - 1) ? HIGH_RAW : LANES - 1;

    branch_t [RAILS-1:0] picked;

    // Bases outside the lane's range give zero branches
    always_comb begin
      picked = '0;
      for (int p = LOW; p <= HIGH; p++) begin
        if (base_s1[m] == BASE_W'(p)) begin
          for (int rail = 0; rail < RAILS; rail++) picked[rail] = branch_s1[rail][p];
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
  logic signed [    RAILS-1:0][ITP_LANES-1:0][ B1_W-1:0] b1_s3;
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
          sum3 = (SUM_W'($signed(select_s2[rail][m].b2)) <<< (GUARD + MU_W)) +
              ((SUM_W'($signed(select_s2[rail][m].b3)) * mu_signed) <<< GUARD) + HALF_MU;
          a2_s3[rail][m] <= A2_W'(sum3 >>> MU_W);
          b1_s3[rail][m] <= select_s2[rail][m].b1;
          b0_s3[rail][m] <= select_s2[rail][m].b0;

          mu_signed = SUM_W'($signed({1'b0, mu_s3[m]}));
          sum4 = (SUM_W'($signed(b1_s3[rail][m])) <<< (GUARD + MU_W)) +
              SUM_W'($signed(a2_s3[rail][m])) * mu_signed + HALF_MU;
          a1_s4[rail][m] <= A1_W'(sum4 >>> MU_W);
          b0_s4[rail][m] <= b0_s3[rail][m];

          mu_signed = SUM_W'($signed({1'b0, mu_s4[m]}));
          sum5 = (SUM_W'($signed(b0_s4[rail][m])) <<< (GUARD + MU_W + 1)) +
              SUM_W'($signed(a1_s4[rail][m])) * mu_signed + HALF_Y;
          y_s5[rail][m] <= Y_W'(sum5 >>> (GUARD + MU_W + 1));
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
