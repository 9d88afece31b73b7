// =============================================================================
// dl_cpr_bps.sv : blind phase search over 32 test phases
// =============================================================================

module dl_cpr_bps
  import dl_pkg::*;
#(
    localparam int HALF_W  = 6,
    localparam int INDEX_W = 5
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            step,
    input  sym_blk_t                                        sym_in,
    input  logic                                            live_in,
    input  fmt_blk_t                                        fmt_in,
    input  logic     [       1:0][SYMBOLS-1:0]              known_in,
    input  logic     [       1:0][SYMBOLS-1:0]              idle_in,
    input  logic     [       1:0][SYMBOLS-1:0]              start_in,
    input  logic     [HALF_W-1:0]                           half_in,
    output logic     [       1:0][SYMBOLS-1:0][INDEX_W-1:0] index
);

  localparam int PHASES = 32;
  localparam int CENTRE = PHASES / 2;
  localparam int Z_W = 8;
  localparam int CONST_W = 9;
  localparam int PROD_W = 16;
  localparam int ROT_W = 9;
  localparam int ROT_SHIFT = 7;
  localparam int DIST_W = 5;
  localparam int DIST_MAX = 31;
  localparam int D_W = 11;
  localparam int SUM_W = 17;

  typedef logic signed [Z_W-1:0] z_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ROT_W-1:0] rot_t;
  typedef logic [DIST_W-1:0] dist_t;

  // ===========================================================================
  // Rotation constants, round(128 cos) and round(128 sin) of k/128 turn
  // ===========================================================================
  // verilog_format: off
  localparam int C_TABLE[CENTRE+1] = '{128, 128, 127, 127, 126, 124, 122, 121, 118,
                                       116, 113, 110, 106, 103,  99,  95,  91};
  localparam int S_TABLE[CENTRE+1] = '{  0,   6,  13,  19,  25,  31,  37,  43,  49,
                                        55,  60,  66,  71,  76,  81,  86,  91};
  // verilog_format: on

  // ===========================================================================
  // Stage 1: reduced symbol
  // ===========================================================================
  // Symbols and live enter with the step, the settings one step later from
  // the active configuration of the block in stage 1.
  localparam logic signed [SYM_W-1:0] Z_MAX = SYM_W'(127);

  function automatic z_t reduce(input logic signed [SYM_W-1:0] value);
    logic signed [SYM_W-1:0] quarter;
    quarter = (value >>> 2) + $signed(SYM_W'(value[1]));
    if (quarter > Z_MAX) return Z_MAX[Z_W-1:0];
    return quarter[Z_W-1:0];
  endfunction

  z_t z_re[2][SYMBOLS];
  z_t z_im[2][SYMBOLS];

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
          z_re[p][n] <= live_in ? reduce(sym_in[p][n].re) : '0;
          z_im[p][n] <= live_in ? reduce(sym_in[p][n].im) : '0;
        end
      end
    end
  end

  // ===========================================================================
  // Per-block settings along the pipe
  // ===========================================================================
  // The distance grid is QPSK for a known symbol, and a symbol of the
  // Viterbi-Viterbi estimator is idle here.
  typedef logic [1:0][SYMBOLS-1:0] flags_t;

  fmt_blk_t              grid_q [2];
  flags_t                idle_q [2];
  flags_t                start_q[4];
  logic     [HALF_W-1:0] half_q [4];
  logic     [       4:0] live_q;

  fmt_blk_t              grid_in;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int n = 0; n < SYMBOLS; n++) grid_in[p][n] = known_in[p][n] ? FMT_QPSK : fmt_in[p][n];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grid_q  <= '{default: fmt_blk_t'('0)};
      idle_q  <= '{default: '0};
      start_q <= '{default: '0};
      half_q  <= '{default: '0};
      live_q  <= '0;
    end else if (step) begin
      grid_q[0]  <= grid_in;
      grid_q[1]  <= grid_q[0];
      idle_q[0]  <= idle_in;
      idle_q[1]  <= idle_q[0];
      start_q[0] <= start_in;
      half_q[0]  <= half_in;
      live_q     <= {live_q[3:0], live_in};
      for (int k = 1; k < 4; k++) begin
        start_q[k] <= start_q[k-1];
        half_q[k]  <= half_q[k-1];
      end
    end
  end

  // ===========================================================================
  // Stage 2: reduced symbol held
  // ===========================================================================
  // The rotation is one adder tree per rail, so the symbol waits a step
  // here instead of the products. A symbol of the other estimator enters as
  // zero, so the rotation trees of its lane do not toggle.
  z_t z_re_q[2][SYMBOLS];
  z_t z_im_q[2][SYMBOLS];

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          z_re_q[p][n] <= idle_in[p][n] ? '0 : z_re[p][n];
          z_im_q[p][n] <= idle_in[p][n] ? '0 : z_im[p][n];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 3: rotated rails of every test phase
  // ===========================================================================
  // A constant product is the sum of the symbol shifted by the nonzero
  // digits of the constant in canonical signed-digit form, so each rail
  // with its rounding constant is one tree of at most nine terms.
  function automatic prod_t scale(input z_t value, input int factor);
    prod_t result;
    int    rest;
    int    digit;
    result = '0;
    rest   = factor;
    for (int i = 0; i < CONST_W + 1; i++) begin
      if (rest % 2 != 0) begin
        digit = 2 - rest % 4;
        if (digit > 0) result = result + (PROD_W'(value) <<< i);
        else result = result - (PROD_W'(value) <<< i);
        rest = rest - digit;
      end
      rest = rest / 2;
    end
    return result;
  endfunction

  localparam prod_t ROT_HALF = PROD_W'(1 << (ROT_SHIFT - 1));

  rot_t rot_re[2][SYMBOLS][PHASES];
  rot_t rot_im[2][SYMBOLS][PHASES];

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          for (int b = 0; b < PHASES; b++) begin
            logic  [4:0] k;
            prod_t       re_sum;
            prod_t       im_sum;
            k = 5'((b >= CENTRE) ? b - CENTRE : CENTRE - b);
            if (b >= CENTRE) begin
              re_sum = scale(z_re_q[p][n], C_TABLE[k]) + scale(z_im_q[p][n], S_TABLE[k]) + ROT_HALF;
              im_sum = scale(z_im_q[p][n], C_TABLE[k]) - scale(z_re_q[p][n], S_TABLE[k]) + ROT_HALF;
            end else begin
              re_sum = scale(z_re_q[p][n], C_TABLE[k]) - scale(z_im_q[p][n], S_TABLE[k]) + ROT_HALF;
              im_sum = scale(z_im_q[p][n], C_TABLE[k]) + scale(z_re_q[p][n], S_TABLE[k]) + ROT_HALF;
            end
            rot_re[p][n][b] <= rot_t'(re_sum >>> ROT_SHIFT);
            rot_im[p][n][b] <= rot_t'(im_sum >>> ROT_SHIFT);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 4: rail distances to the grid at quarter scale
  // ===========================================================================
  // Offset from the decided level at quarter scale, clipped
  function automatic dist_t rail_distance(input fmt_e fmt, input rot_t value);
    logic [2:0] decided;
    rot_t       level;
    rot_t       error;
    rot_t       magnitude;
    decided = grid_decide(GRID_THRESH_QUARTER, fmt, int'(value));
    unique case (fmt)
      FMT_16QAM: level = rot_t'(GRID_LEVEL_QUARTER[1][decided]);
      FMT_64QAM: level = rot_t'(GRID_LEVEL_QUARTER[2][decided]);
      default:   level = rot_t'(GRID_LEVEL_QUARTER[0][decided]);
    endcase
    error     = value - level;
    magnitude = error[ROT_W-1] ? -error : error;
    return (magnitude > rot_t'(DIST_MAX)) ? dist_t'(DIST_MAX) : dist_t'(magnitude);
  endfunction

  dist_t dist_re[2][SYMBOLS][PHASES];
  dist_t dist_im[2][SYMBOLS][PHASES];

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          for (int b = 0; b < PHASES; b++) begin
            dist_re[p][n][b] <= idle_q[1][p][n] ? '0 : rail_distance(grid_q[1][p][n],
                                                                     rot_re[p][n][b]);
            dist_im[p][n][b] <= idle_q[1][p][n] ? '0 : rail_distance(grid_q[1][p][n],
                                                                     rot_im[p][n][b]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 5: distance of every test phase
  // ===========================================================================
  // A square is written as its bit products with each cross product taken
  // once at double weight. Synthesis builds a full multiplier for t * t and
  // would not share the mirrored partial products.
  function automatic logic [D_W-1:0] square(input dist_t value);
    logic [D_W-1:0] result;
    result = '0;
    for (int i = 0; i < DIST_W; i++) begin
      result = result + (D_W'(value[i]) << (2 * i));
      for (int j = i + 1; j < DIST_W; j++) begin
        result = result + (D_W'(value[i] & value[j]) << (i + j + 1));
      end
    end
    return result;
  endfunction

  logic [1:0][SYMBOLS-1:0][PHASES-1:0][D_W-1:0] distance;

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          for (int b = 0; b < PHASES; b++) begin
            distance[p][n][b] <= square(dist_re[p][n][b]) + square(dist_im[p][n][b]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stages 6 to 9+LA: window sums
  // ===========================================================================
  logic [1:0][SYMBOLS-1:0][PHASES-1:0][SUM_W-1:0] sum;

  dl_cpr_slide #(
      .CHANNELS(PHASES),
      .VALUE_W (D_W),
      .SUM_W   (SUM_W)
  ) u_slide (
      .clk     (clk),
      .rst_n   (rst_n),
      .step    (step),
      .value_in(distance),
      .live_in (live_q[4]),
      .start_in(start_q[3]),
      .half_in (half_q[3]),
      .sum     (sum)
  );

  // ===========================================================================
  // Stages 10+LA to 12+LA: minimum search
  // ===========================================================================
  dl_cpr_min #(
      .COUNT  (PHASES),
      .VALUE_W(SUM_W)
  ) u_min (
      .clk  (clk),
      .step (step),
      .value(sum),
      .index(index)
  );

endmodule
