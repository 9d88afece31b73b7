// =============================================================================
// dl_mon_sep.sv : output power covariance test for ACQ_CMA
// =============================================================================

module dl_mon_sep
  import dl_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     step,
    input  logic     restart,
    input  logic     live,
    input  sym_blk_t r,
    output logic     decided,
    output logic     mixed
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int POWER_SHIFT = 7;
  localparam int POWER_W = 2 * SYM_W - POWER_SHIFT;
  localparam int PRODUCT_W = 2 * POWER_W;
  localparam int GROUP = 8;
  localparam int GROUPS = (SYMBOLS + GROUP - 1) / GROUP;
  localparam int LANE_SHIFT = $clog2(SYMBOLS);
  localparam int WINDOW_SHIFT = 8;
  localparam int MEAN_SHIFT = WINDOW_SHIFT + LANE_SHIFT;
  localparam int DEFICIT_SHIFT = 5;
  localparam int BOUND_FACTOR = 7;
  localparam int GROUP_POWER_W = POWER_W + $clog2(GROUP);
  localparam int GROUP_PRODUCT_W = PRODUCT_W + $clog2(GROUP);
  localparam int STEP_POWER_W = POWER_W + LANE_SHIFT;
  localparam int STEP_PRODUCT_W = PRODUCT_W + LANE_SHIFT;
  localparam int SUM_POWER_W = STEP_POWER_W + WINDOW_SHIFT;
  localparam int SUM_PRODUCT_W = STEP_PRODUCT_W + WINDOW_SHIFT;
  localparam int COUNT_W = WINDOW_SHIFT;
  localparam int DIFF_W = PRODUCT_W + 1;
  localparam int BOUND_W = PRODUCT_W + 3;
  localparam int COMPARE_W = DIFF_W + DEFICIT_SHIFT;

  typedef logic [POWER_W-1:0] power_t;

  function automatic power_t power_of(input sym_t value);
    logic [2*SYM_W-1:0] square;
    square = (2 * SYM_W)'(value.re * value.re) + (2 * SYM_W)'(value.im * value.im);
    return POWER_W'(square >> POWER_SHIFT);
  endfunction

  // ===========================================================================
  // Lane powers and products
  // ===========================================================================
  power_t [       SYMBOLS-1:0]                      power_x;
  power_t [       SYMBOLS-1:0]                      power_y;
  logic   [       SYMBOLS-1:0][      PRODUCT_W-1:0] product;
  logic   [        GROUPS-1:0][  GROUP_POWER_W-1:0] group_x;
  logic   [        GROUPS-1:0][  GROUP_POWER_W-1:0] group_y;
  logic   [        GROUPS-1:0][GROUP_PRODUCT_W-1:0] group_product;
  logic   [  STEP_POWER_W-1:0]                      total_x;
  logic   [  STEP_POWER_W-1:0]                      total_y;
  logic   [  STEP_POWER_W-1:0]                      step_x;
  logic   [  STEP_POWER_W-1:0]                      step_y;
  logic   [STEP_PRODUCT_W-1:0]                      step_product;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_x       <= '0;
      power_y       <= '0;
      product       <= '0;
      group_x       <= '0;
      group_y       <= '0;
      group_product <= '0;
      total_x       <= '0;
      total_y       <= '0;
      step_x        <= '0;
      step_y        <= '0;
      step_product  <= '0;
    end else if (step) begin
      for (int k = 0; k < SYMBOLS; k++) begin
        power_x[k] <= live ? power_of(r[0][k]) : '0;
        power_y[k] <= live ? power_of(r[1][k]) : '0;
        product[k] <= PRODUCT_W'(power_x[k]) * PRODUCT_W'(power_y[k]);
      end

      for (int g = 0; g < GROUPS; g++) begin
        logic [  GROUP_POWER_W-1:0] sum_x;
        logic [  GROUP_POWER_W-1:0] sum_y;
        logic [GROUP_PRODUCT_W-1:0] sum_product;
        sum_x       = '0;
        sum_y       = '0;
        sum_product = '0;
        for (int k = g * GROUP; k < (g + 1) * GROUP && k < SYMBOLS; k++) begin
          sum_x       = sum_x + GROUP_POWER_W'(power_x[k]);
          sum_y       = sum_y + GROUP_POWER_W'(power_y[k]);
          sum_product = sum_product + GROUP_PRODUCT_W'(product[k]);
        end
        group_x[g]       <= sum_x;
        group_y[g]       <= sum_y;
        group_product[g] <= sum_product;
      end

      // The power groups are one step ahead of the product groups
      begin
        logic [  STEP_POWER_W-1:0] sum_x;
        logic [  STEP_POWER_W-1:0] sum_y;
        logic [STEP_PRODUCT_W-1:0] sum_product;
        sum_x       = '0;
        sum_y       = '0;
        sum_product = '0;
        for (int g = 0; g < GROUPS; g++) begin
          sum_x       = sum_x + STEP_POWER_W'(group_x[g]);
          sum_y       = sum_y + STEP_POWER_W'(group_y[g]);
          sum_product = sum_product + STEP_PRODUCT_W'(group_product[g]);
        end
        total_x      <= sum_x;
        total_y      <= sum_y;
        step_x       <= total_x;
        step_y       <= total_y;
        step_product <= sum_product;
      end
    end
  end

  // ===========================================================================
  // Window of 2^WINDOW_SHIFT steps
  // ===========================================================================
  logic [      COUNT_W-1:0] count;
  logic [  SUM_POWER_W-1:0] sum_x;
  logic [  SUM_POWER_W-1:0] sum_y;
  logic [SUM_PRODUCT_W-1:0] sum_product;
  logic [  SUM_POWER_W-1:0] next_x;
  logic [  SUM_POWER_W-1:0] next_y;
  logic [SUM_PRODUCT_W-1:0] next_product;
  logic                     close;

  assign next_x       = sum_x + SUM_POWER_W'(step_x);
  assign next_y       = sum_y + SUM_POWER_W'(step_y);
  assign next_product = sum_product + SUM_PRODUCT_W'(step_product);
  assign close        = (count == '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count       <= '0;
      sum_x       <= '0;
      sum_y       <= '0;
      sum_product <= '0;
    end else if (step) begin
      if (restart || close) begin
        count       <= '0;
        sum_x       <= '0;
        sum_y       <= '0;
        sum_product <= '0;
      end else begin
        count       <= count + 1'b1;
        sum_x       <= next_x;
        sum_y       <= next_y;
        sum_product <= next_product;
      end
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================
  logic        [  POWER_W-1:0] mean_x;
  logic        [  POWER_W-1:0] mean_y;
  logic        [PRODUCT_W-1:0] mean_product;
  logic        [PRODUCT_W-1:0] power_product;
  logic        [PRODUCT_W-1:0] held_product;
  logic signed [   DIFF_W-1:0] deficit;
  logic        [  BOUND_W-1:0] bound;
  logic        [          2:0] stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean_x        <= '0;
      mean_y        <= '0;
      mean_product  <= '0;
      power_product <= '0;
      held_product  <= '0;
      deficit       <= '0;
      bound         <= '0;
      stage_valid   <= '0;
    end else if (step) begin
      mean_x        <= POWER_W'(next_x >> MEAN_SHIFT);
      mean_y        <= POWER_W'(next_y >> MEAN_SHIFT);
      mean_product  <= PRODUCT_W'(next_product >> MEAN_SHIFT);
      power_product <= PRODUCT_W'(mean_x) * PRODUCT_W'(mean_y);
      held_product  <= mean_product;
      deficit       <= signed'(DIFF_W'(power_product)) - signed'(DIFF_W'(held_product));
      bound         <= BOUND_W'(power_product) * BOUND_W'(BOUND_FACTOR);
      stage_valid   <= restart ? '0 : {stage_valid[1:0], close};
    end
  end

  // Only a negative covariance counts, because a power ramp common to both
  // outputs after eq_init gives a positive one.
  assign decided = stage_valid[2] && !restart;
  assign mixed   = (COMPARE_W'(deficit) <<< DEFICIT_SHIFT) > signed'(COMPARE_W'(bound));

endmodule
