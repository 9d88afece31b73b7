// =============================================================================
// dl_ingress_dc.sv : DC offset removal per polarization and rail
// =============================================================================

module dl_ingress_dc
  import dl_pkg::*;
  import dl_ingress_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     step,
    input  raw_t     raw      [POLS][LANES][RAILS],
    input  blk_set_t set_in,
    input  logic     zone_skip,
    input  logic     restart,
    input  logic     clear,
    output corr_t    corr     [POLS][LANES][RAILS],
    output blk_set_t set_out
);

  localparam int LANE_SHIFT = $clog2(LANES);
  localparam int SHIFT_W = $clog2(16 + LANE_SHIFT);

  typedef logic signed [DC_ACC_W-1:0] dc_acc_t;
  typedef logic signed [DC_ACC_W+1:0] dc_diff_t;
  typedef logic signed [DC_PART_W-1:0] part_t;
  typedef logic signed [DC_SUM_W-1:0] sum_t;
  typedef logic signed [DC_SUM_W+DC_FRAC-1:0] scaled_t;
  typedef logic [DC_GROWTH_W-1:0] growth_t;
  typedef logic [DC_COUNT_W-1:0] count_t;

  // The lane sum is two levels of eight-input adds and its mean is a shift
  if (LANES > DC_GROUP * DC_GROUP || (1 << LANE_SHIFT) != LANES) begin : g_lanes_check
    $error("dl_ingress_dc: LANES must be a power of two up to %0d", DC_GROUP * DC_GROUP);
  end

  raw_t           raw_q       [   POLS] [LANES] [    RAILS];
  part_t          part_q      [   POLS] [RAILS] [DC_GROUPS];
  sum_t           total_q     [   POLS] [RAILS];
  dc_acc_t        mean_q      [   POLS] [RAILS];
  corr_t          corr_q      [   POLS] [LANES] [    RAILS];
  blk_set_t       set_q1;
  blk_set_t       set_q2;
  sum_t           total_wait  [DC_WAIT] [ POLS] [    RAILS];
  logic           valid_wait  [DC_WAIT];
  logic     [3:0] shift_wait  [DC_WAIT];
  logic           update;
  logic           restart_now;
  logic           clear_now;
  growth_t        growth_q;
  count_t         count_q;
  growth_t        growth_base;
  count_t         count_base;
  growth_t        leak_shift;
  logic           growth_done;
  growth_t        growth_next;
  count_t         count_next;

  function automatic part_t add8_part(input part_t v[DC_GROUP]);
    return ((v[0] + v[1]) + (v[2] + v[3])) + ((v[4] + v[5]) + (v[6] + v[7]));
  endfunction

  function automatic sum_t add8_sum(input sum_t v[DC_GROUP]);
    return ((v[0] + v[1]) + (v[2] + v[3])) + ((v[4] + v[5]) + (v[6] + v[7]));
  endfunction

  // ===========================================================================
  // Stage 1: input rails and lane sums in groups of eight
  // ===========================================================================
  // The stage registers load on the step, so their clock is gated
  logic step_clk;

  dl_clkgate u_step_gate (
      .clk    (clk),
      .en     (step || !rst_n),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      set_q1 <= '0;
      for (int p = 0; p < POLS; p++) begin
        for (int r = 0; r < RAILS; r++) begin
          for (int l = 0; l < LANES; l++) raw_q[p][l][r] <= '0;
          for (int g = 0; g < DC_GROUPS; g++) part_q[p][r][g] <= '0;
        end
      end
    end else if (step || CLOCK_GATING) begin
      set_q1 <= set_in;
      for (int p = 0; p < POLS; p++) begin
        for (int r = 0; r < RAILS; r++) begin
          for (int l = 0; l < LANES; l++) raw_q[p][l][r] <= raw[p][l][r];
          for (int g = 0; g < DC_GROUPS; g++) begin
            part_t group[DC_GROUP];
            for (int k = 0; k < DC_GROUP; k++) begin
              group[k] = (DC_GROUP * g + k < LANES) ? part_t'(raw[p][DC_GROUP*g+k][r]) : '0;
            end
            part_q[p][r][g] <= add8_part(group);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: subtract the common mean, and finish the lane sum
  // ===========================================================================
  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      set_q2 <= '0;
      for (int p = 0; p < POLS; p++) begin
        for (int r = 0; r < RAILS; r++) begin
          total_q[p][r] <= '0;
          for (int l = 0; l < LANES; l++) corr_q[p][l][r] <= '0;
        end
      end
    end else if (step || CLOCK_GATING) begin
      set_q2 <= set_q1;
      for (int p = 0; p < POLS; p++) begin
        for (int r = 0; r < RAILS; r++) begin
          sum_t parts[DC_GROUP];
          for (int g = 0; g < DC_GROUP; g++) begin
            parts[g] = (g < DC_GROUPS) ? sum_t'(part_q[p][r][g]) : '0;
          end
          total_q[p][r] <= add8_sum(parts);
          for (int l = 0; l < LANES; l++) begin
            corr_q[p][l][r] <= dc_correct(raw_q[p][l][r], mean_q[p][r], set_q1.dc_en);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stages D3 to D24: wait for the superframe flags of the block
  // ===========================================================================
  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      for (int w = 0; w < DC_WAIT; w++) begin
        valid_wait[w] <= 1'b0;
        shift_wait[w] <= '0;
        for (int p = 0; p < POLS; p++) begin
          for (int r = 0; r < RAILS; r++) total_wait[w][p][r] <= '0;
        end
      end
    end else if (step || CLOCK_GATING) begin
      valid_wait[0] <= set_q2.valid;
      shift_wait[0] <= set_q2.dc_shift;
      total_wait[0] <= total_q;
      for (int w = 1; w < DC_WAIT; w++) begin
        valid_wait[w] <= valid_wait[w-1];
        shift_wait[w] <= shift_wait[w-1];
        total_wait[w] <= total_wait[w-1];
      end
    end
  end

  // ===========================================================================
  // Mean: leak toward the lane mean of the block
  // ===========================================================================
  // A block near the known symbols of the superframe leaves the mean alone
  assign update = step && valid_wait[DC_WAIT-1] && !zone_skip;
  assign restart_now = step && restart;
  assign clear_now = restart_now && clear;

  // Leak shift: the growth shift, limited by dc_shift of the block
  always_comb begin
    growth_base = growth_q;
    if (clear_now) growth_base = growth_t'(DC_GROWTH_CLEAR);
    else if (restart_now) growth_base = growth_t'(DC_GROWTH_FIRST);
  end

  assign count_base  = restart_now ? '0 : count_q;
  assign leak_shift  = (growth_base < shift_wait[DC_WAIT-1]) ? growth_base : shift_wait[DC_WAIT-1];
  assign growth_done = count_base == count_t'((1 << growth_base) - 1);

  // The gear registers change on an update or a restart, the mean on an
  // update or a clear
  logic mean_clk;

  dl_clkgate u_mean_gate (
      .clk    (clk),
      .en     (update || restart_now || !rst_n),
      .test_en(1'b0),
      .gclk   (mean_clk)
  );

  // Growth shift and update count
  always_comb begin
    growth_next = growth_base;
    count_next  = count_base;
    if (update && growth_base < growth_t'(DC_GROWTH_MAX)) begin
      if (growth_done) begin
        growth_next = growth_base + growth_t'(1);
        count_next  = '0;
      end else begin
        count_next = count_base + count_t'(1);
      end
    end
  end

  // The gated build leaves the enable to the gate
  always_ff @(posedge mean_clk) begin
    if (!rst_n) begin
      growth_q <= growth_t'(DC_GROWTH_MAX);
      count_q  <= '0;
      for (int p = 0; p < POLS; p++) begin
        for (int r = 0; r < RAILS; r++) mean_q[p][r] <= '0;
      end
    end else if (update || restart_now || CLOCK_GATING) begin
      growth_q <= growth_next;
      count_q  <= count_next;
      for (int p = 0; p < POLS; p++) begin
        for (int r = 0; r < RAILS; r++) begin
          dc_acc_t mean_base;
          mean_base = clear_now ? '0 : mean_q[p][r];
          if (update) begin
            mean_q[p][r] <= mean_base - (mean_base >>> leak_shift) + dc_acc_t'(
                scaled_t'({total_wait[DC_WAIT-1][p][r], {DC_FRAC{1'b0}}}) >>>
                (SHIFT_W'(leak_shift) + SHIFT_W'(LANE_SHIFT))
            );
          end else begin
            mean_q[p][r] <= mean_base;
          end
        end
      end
    end
  end

  function automatic corr_t dc_correct(input raw_t sample, input dc_acc_t mean, input logic en);
    dc_acc_t  scaled;
    dc_diff_t diff;
    scaled = {sample, {DC_FRAC{1'b0}}};
    diff   = dc_diff_t'(scaled) - dc_diff_t'(mean) + dc_diff_t'(1 << (DC_OUT_SHR - 1));
    if (en) return corr_t'(diff >>> DC_OUT_SHR);
    return corr_t'(sample) <<< 2;
  endfunction

  assign corr    = corr_q;
  assign set_out = set_q2;

endmodule
