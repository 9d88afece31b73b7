// =============================================================================
// dl_mimo.sv : 2x2 T/2-spaced butterfly equalizer
// =============================================================================

module dl_mimo
  import dl_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          dl_blk_if.dst   in,
          dl_coef_if.mimo coef,
          dl_sym_if.src   out,
          dl_cfg_if.unit  cfg_if
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int CENTRE = MAX_TAPS / 2;
  localparam int WIN = LANES + MAX_TAPS - 2;
  localparam int PROD_W = TAP_W + SMP_W + 1;
  localparam int TERMS = 2 * MAX_TAPS;
  localparam int SUM_W = PROD_W + $clog2(TERMS);
  localparam int TREE_LAT = tree_latency((TERMS + 3) / 4);
  localparam int CORE_LAT = 4 + TREE_LAT;
  localparam int TAP_IDX_W = $clog2(MAX_TAPS + 1);
  localparam int TAPS_MIN = 8;

  if (CORE_LAT != LAT_MIMO) begin : g_latency_check
    $error("dl_mimo pipeline does not match LAT_MIMO");
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================
  // Only the tap count of the set is used here
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t                 cfg_active;
  logic                 cfg_applied;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TAP_IDX_W-1:0] num_taps;
  logic [ MAX_TAPS-1:0] tap_used;

  dl_cfg_stage #(
      .SAMPLE(1'b0)
  ) u_cfg (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (in.step && in.sb.live),
      .seq      (in.sb.seq),
      .start_cnt(2'd0),
      .cfg_if   (cfg_if),
      .active   (cfg_active),
      .applied  (cfg_applied)
  );

  // Taps clamped to 8..MAX_TAPS in steps of four
  always_comb begin
    if (cfg_active.num_taps >= 5'(MAX_TAPS)) num_taps = TAP_IDX_W'(MAX_TAPS);
    else if (cfg_active.num_taps < 5'(TAPS_MIN)) num_taps = TAP_IDX_W'(TAPS_MIN);
    else num_taps = TAP_IDX_W'({cfg_active.num_taps[4:2], 2'b00});
  end

  always_comb begin
    for (int m = 0; m < MAX_TAPS; m++) begin
      tap_used[m] = (m + int'(num_taps) / 2 >= CENTRE) && (m < CENTRE + int'(num_taps) / 2);
    end
  end

  // ===========================================================================
  // Sample window
  // ===========================================================================
  smp_t    [1:0][WIN-1:0] window;
  blk_sb_t                window_sb;

  dl_mimo_window u_window (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (in.step),
      .data     (in.data),
      .sb       (in.sb),
      .window   (window),
      .window_sb(window_sb)
  );

  // ===========================================================================
  // Active bank
  // ===========================================================================
  taps_t active;
  taps_t bank_pick;
  taps_t bank_next;
  logic  bank_hit;
  logic  landing;

  assign bank_hit  = in.sb.live && coef.load && (coef.tag == in.sb.seq);
  assign landing   = in.sb.live && (in.sb.shift != SHIFT_NONE) && in.sb.shift_taps;
  assign bank_pick = bank_hit ? coef.taps : active;

  // Centroid landing moves every filter by two T/2 positions
  always_comb begin
    bank_next = bank_pick;
    if (landing) begin
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          for (int m = 0; m < MAX_TAPS; m++) begin
            if (in.sb.shift == SHIFT_DROP)
              bank_next[i][j][m] = (m >= 2) ? bank_pick[i][j][m-2] : '0;
            else bank_next[i][j][m] = (m < MAX_TAPS - 2) ? bank_pick[i][j][m+2] : '0;
          end
        end
      end
    end
  end

  // The bank changes only on a load or a landing, so its clock is gated
  logic bank_en;
  logic bank_clk;

  assign bank_en = in.step && (bank_hit || landing);

  dl_clkgate u_bank_gate (
      .clk    (clk),
      .en     (bank_en || !rst_n),
      .test_en(1'b0),
      .gclk   (bank_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge bank_clk) begin
    if (!rst_n) active <= '0;
    else if (bank_en || CLOCK_GATING) active <= bank_next;
  end

  assign coef.active = active;

  // ===========================================================================
  // Operands with pre-additions
  // ===========================================================================
  // Each complex product uses three real products (integer Gauss form):
  //   k1 = tr·(xr + xi), k2 = xr·(ti - tr), k3 = xi·(tr + ti)
  //   re = k1 - k3,      im = k1 + k2
  // and the three are summed over the taps separately, so the butterfly
  // holds three real filters per output instead of four.
  localparam int PRE_W = SMP_W + 1;

  typedef struct packed {
    logic signed [PRE_W-1:0] plus;
    logic signed [SMP_W-1:0] im;
    logic signed [SMP_W-1:0] re;
  } smp_op_t;

  typedef struct packed {
    logic signed [PRE_W-1:0] plus;
    logic signed [PRE_W-1:0] minus;
    logic signed [TAP_W-1:0] re;
  } tap_op_t;

  smp_op_t [         1:0][WIN-1:0]               smp_op;
  tap_op_t [         1:0][    1:0][MAX_TAPS-1:0] tap_op;
  logic    [MAX_TAPS-1:0]                        tap_used_op;

  always_ff @(posedge clk) begin
    if (in.step) begin
      for (int j = 0; j < 2; j++) begin
        for (int w = 0; w < WIN; w++) begin
          smp_op[j][w].re   <= window[j][w].re;
          smp_op[j][w].im   <= window[j][w].im;
          smp_op[j][w].plus <= PRE_W'(window[j][w].re) + PRE_W'(window[j][w].im);
        end
      end

      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          for (int m = 0; m < MAX_TAPS; m++) begin
            if (tap_used[m]) begin
              tap_op[i][j][m].re <= active[i][j][m].re;
              tap_op[i][j][m].minus <= PRE_W'(active[i][j][m].im) - PRE_W'(active[i][j][m].re);
              tap_op[i][j][m].plus <= PRE_W'(active[i][j][m].re) + PRE_W'(active[i][j][m].im);
            end else begin
              tap_op[i][j][m] <= '0;
            end
          end
        end
      end

      tap_used_op <= tap_used;
    end
  end

  // ===========================================================================
  // Products summed in groups of four terms
  // ===========================================================================
  // Each group is one multiply-add, so synthesis builds one compressor tree
  // and one carry-propagate adder per group and filter.
  localparam int GROUPS = (TERMS + 3) / 4;
  localparam int GROUP_W = PROD_W + 2;

  logic signed [1:0][SYMBOLS-1:0][GROUPS-1:0][GROUP_W-1:0] part_k1;
  logic signed [1:0][SYMBOLS-1:0][GROUPS-1:0][GROUP_W-1:0] part_k2;
  logic signed [1:0][SYMBOLS-1:0][GROUPS-1:0][GROUP_W-1:0] part_k3;

  smp_op_t [1:0][SYMBOLS-1:0][MAX_TAPS-1:0] sample_op;

  // Samples of unused taps are isolated as well, with the mask of their block
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        for (int m = 0; m < MAX_TAPS; m++) begin
          sample_op[j][n][m] = tap_used_op[m] ? smp_op[j][2*n+MAX_TAPS-1-m] : '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in.step) begin
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          for (int g = 0; g < GROUPS; g++) begin
            logic signed [GROUP_W-1:0] group_k1;
            logic signed [GROUP_W-1:0] group_k2;
            logic signed [GROUP_W-1:0] group_k3;

            group_k1 = '0;
            group_k2 = '0;
            group_k3 = '0;
            for (int t = 4 * g; t < 4 * g + 4 && t < TERMS; t++) begin
              group_k1 = group_k1 + GROUP_W'(tap_op[i][t/MAX_TAPS][t%MAX_TAPS].re
                  * sample_op[t/MAX_TAPS][n][t%MAX_TAPS].plus);
              group_k2 = group_k2 + GROUP_W'(tap_op[i][t/MAX_TAPS][t%MAX_TAPS].minus
                  * sample_op[t/MAX_TAPS][n][t%MAX_TAPS].re);
              group_k3 = group_k3 + GROUP_W'(tap_op[i][t/MAX_TAPS][t%MAX_TAPS].plus
                  * sample_op[t/MAX_TAPS][n][t%MAX_TAPS].im);
            end
            part_k1[i][n][g] <= group_k1;
            part_k2[i][n][g] <= group_k2;
            part_k3[i][n][g] <= group_k3;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Adder trees, recombination, rounding and saturation
  // ===========================================================================
  localparam int SCALED_W = SUM_W - 8;
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(128);
  localparam logic signed [SCALED_W-1:0] SYM_MAX = SCALED_W'((1 << (SYM_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] SYM_MIN = -SCALED_W'(1 << (SYM_W - 1));

  // The filter sums wrap in SUM_W bits, which is exact because re and im fit
  function automatic logic signed [SYM_W-1:0] round_sat(input logic signed [SUM_W-1:0] value);
    logic signed [SCALED_W-1:0] scaled;
    scaled = SCALED_W'((value + HALF) >>> 8);
    if (scaled > SYM_MAX) return SYM_W'(SYM_MAX);
    if (scaled < SYM_MIN) return SYM_W'(SYM_MIN);
    return SYM_W'(scaled);
  endfunction

  sym_blk_t y;

  for (genvar i = 0; i < 2; i++) begin : g_out
    for (genvar n = 0; n < SYMBOLS; n++) begin : g_sym
      logic signed [SUM_W-1:0] sum_k1;
      logic signed [SUM_W-1:0] sum_k2;
      logic signed [SUM_W-1:0] sum_k3;

      dl_mimo_tree #(
          .NUM  (GROUPS),
          .IN_W (GROUP_W),
          .OUT_W(SUM_W)
      ) u_tree_k1 (
          .clk  (clk),
          .step (in.step),
          .terms(part_k1[i][n]),
          .sum  (sum_k1)
      );

      dl_mimo_tree #(
          .NUM  (GROUPS),
          .IN_W (GROUP_W),
          .OUT_W(SUM_W)
      ) u_tree_k2 (
          .clk  (clk),
          .step (in.step),
          .terms(part_k2[i][n]),
          .sum  (sum_k2)
      );

      dl_mimo_tree #(
          .NUM  (GROUPS),
          .IN_W (GROUP_W),
          .OUT_W(SUM_W)
      ) u_tree_k3 (
          .clk  (clk),
          .step (in.step),
          .terms(part_k3[i][n]),
          .sum  (sum_k3)
      );

      always_ff @(posedge clk) begin
        if (in.step) begin
          y[i][n].re <= round_sat(sum_k1 - sum_k3);
          y[i][n].im <= round_sat(sum_k1 + sum_k2);
        end
      end
    end
  end

  // ===========================================================================
  // Sideband
  // ===========================================================================
  blk_sb_t sb_pipe[LAT_MIMO-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < LAT_MIMO - 1; k++) sb_pipe[k] <= '0;
    end else if (in.step) begin
      sb_pipe[0] <= window_sb;
      for (int k = 1; k < LAT_MIMO - 1; k++) sb_pipe[k] <= sb_pipe[k-1];
    end
  end

  assign out.data = y;
  assign out.sb   = sb_pipe[LAT_MIMO-2];

endmodule
