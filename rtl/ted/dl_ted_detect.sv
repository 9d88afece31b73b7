// =============================================================================
// dl_ted_detect.sv : Gardner timing error summed per sample step
// =============================================================================

module dl_ted_detect
  import dl_pkg::*;
  import dl_ted_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 step,
    input  logic     [CNT_W-1:0] count,
    input  logic                 on_time,
    input  itp_blk_t             data,
    output ted_err_t             err,
    output logic                 err_valid
);

  // Adder tree sizes, four terms per stage
  localparam int TREE_N0 = ITP_LANES;
  localparam int TREE_N1 = (TREE_N0 + 3) / 4;
  localparam int TREE_N2 = (TREE_N1 + 3) / 4;
  localparam int TREE_N3 = (TREE_N2 + 3) / 4;
  localparam int TREE_N4 = (TREE_N3 + 3) / 4;

  typedef logic signed [TED_D_W-1:0] diff_t;
  typedef logic signed [TED_PROD_W-1:0] prod_t;
  typedef logic signed [TED_LANE_W-1:0] lane_t;

  smp_t                 hist       [     POLS] [        2];
  smp_t                 ext        [     POLS] [  EXT_LEN];
  logic     [CNT_W-1:0] count_safe;

  // Stage registers
  diff_t                diff_re_t1 [     POLS] [ITP_LANES];
  diff_t                diff_im_t1 [     POLS] [ITP_LANES];
  smp_t                 mid_t1     [     POLS] [ITP_LANES];
  prod_t                prod_re_t2 [     POLS] [ITP_LANES];
  prod_t                prod_im_t2 [     POLS] [ITP_LANES];
  lane_t                lane_t3    [ITP_LANES];
  ted_err_t             tree_t     [      4:7] [  TREE_N1];
  logic     [      7:1] active;

  if (TREE_N4 != 1) begin : g_tree_check
    $error("dl_ted_detect: error tree needs more stages for LANES = %0d", LANES);
  end

  // ===========================================================================
  // Interpolants extended with the last two of earlier steps
  // ===========================================================================
  assign count_safe = (count > CNT_W'(ITP_LANES)) ? CNT_W'(ITP_LANES) : count;

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      ext[p][0] = hist[p][0];
      ext[p][1] = hist[p][1];
      for (int m = 0; m < ITP_LANES; m++) ext[p][m+2] = data[p][m];
    end
  end

  // ===========================================================================
  // T1: symbol difference on every valid on-time lane
  // ===========================================================================
  // The detector stages load on the step, so their clock is gated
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
      active[1] <= 1'b0;
      for (int p = 0; p < POLS; p++) begin
        hist[p][0] <= '0;
        hist[p][1] <= '0;
        for (int m = 0; m < ITP_LANES; m++) begin
          diff_re_t1[p][m] <= '0;
          diff_im_t1[p][m] <= '0;
          mid_t1[p][m]     <= '0;
        end
      end
    end else if (step || CLOCK_GATING) begin
      active[1] <= (count_safe != '0);
      for (int p = 0; p < POLS; p++) begin
        hist[p][0] <= ext[p][count_safe];
        hist[p][1] <= ext[p][count_safe+1];
        for (int m = 0; m < ITP_LANES; m++) begin
          mid_t1[p][m] <= ext[p][m+1];
          if (CNT_W'(m) < count_safe && (m[0] != on_time)) begin
            diff_re_t1[p][m] <= diff_t'(ext[p][m].re) - diff_t'(ext[p][m+2].re);
            diff_im_t1[p][m] <= diff_t'(ext[p][m].im) - diff_t'(ext[p][m+2].im);
          end else begin
            diff_re_t1[p][m] <= '0;
            diff_im_t1[p][m] <= '0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // T2, T3: products with the midpoint, sum per lane
  // ===========================================================================
  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      active[3:2] <= '0;
      for (int m = 0; m < ITP_LANES; m++) begin
        lane_t3[m] <= '0;
        for (int p = 0; p < POLS; p++) begin
          prod_re_t2[p][m] <= '0;
          prod_im_t2[p][m] <= '0;
        end
      end
    end else if (step || CLOCK_GATING) begin
      active[3:2] <= active[2:1];
      for (int m = 0; m < ITP_LANES; m++) begin
        for (int p = 0; p < POLS; p++) begin
          prod_re_t2[p][m] <= prod_t'(diff_re_t1[p][m]) * prod_t'(mid_t1[p][m].re);
          prod_im_t2[p][m] <= prod_t'(diff_im_t1[p][m]) * prod_t'(mid_t1[p][m].im);
        end
        lane_t3[m] <= lane_t'(prod_re_t2[0][m]) + lane_t'(prod_im_t2[0][m])
            + lane_t'(prod_re_t2[1][m]) + lane_t'(prod_im_t2[1][m]);
      end
    end
  end

  // ===========================================================================
  // T4 to T7: adder tree over the lanes
  // ===========================================================================
  always_ff @(posedge step_clk) begin
    if (!rst_n) begin
      active[7:4] <= '0;
      for (int s = 4; s <= 7; s++) begin
        for (int i = 0; i < TREE_N1; i++) tree_t[s][i] <= '0;
      end
    end else if (step || CLOCK_GATING) begin
      active[7:4] <= active[6:3];
      for (int i = 0; i < TREE_N1; i++) tree_t[4][i] <= lane_sum(i);
      for (int s = 5; s <= 7; s++) begin
        for (int i = 0; i < TREE_N1; i++) begin
          tree_t[s][i] <= (i < tree_size(s)) ? sum4(tree_t[s-1], tree_size(s - 1), i) : '0;
        end
      end
    end
  end

  function automatic ted_err_t lane_sum(input int i);
    ted_err_t acc;
    acc = '0;
    for (int k = 0; k < 4; k++) begin
      if (4 * i + k < TREE_N0) acc = acc + ted_err_t'(lane_t3[4*i+k]);
    end
    return acc;
  endfunction

  function automatic int tree_size(input int stage);
    case (stage)
      4: return TREE_N1;
      5: return TREE_N2;
      6: return TREE_N3;
      default: return TREE_N4;
    endcase
  endfunction

  function automatic ted_err_t sum4(input ted_err_t terms[TREE_N1], input int count_in,
                                    input int i);
    ted_err_t acc;
    acc = '0;
    for (int k = 0; k < 4; k++) begin
      if (4 * i + k < count_in) acc = acc + terms[4*i+k];
    end
    return acc;
  endfunction

  assign err       = tree_t[7][0];
  assign err_valid = active[7];

endmodule
