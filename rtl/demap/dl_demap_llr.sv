// =============================================================================
// dl_demap_llr.sv : Gray max-log LLRs scaled by inverse noise
// =============================================================================

module dl_demap_llr
  import dl_pkg::*;
#(
    localparam int S       = SYMBOLS,
    localparam int RAILS   = 4,
    localparam int BITS    = 3,
    localparam int MAG_W   = SYM_W,
    localparam int T_W     = 11,
    localparam int RT_W    = 9,
    localparam int FRAC_W  = 6,
    localparam int LEAD_W  = 4,
    localparam int EXP_W   = 5,
    localparam int PROD_W  = T_W + RT_W,
    localparam int LLR_MAX = 15
) (
    input  logic                            clk,
    input  logic                            step,
    input  sym_blk_t                        r,
    input  fmt_e                            fmt,
    input  logic     [NV_W-1:0]             nv,
    output logic     [   S-1:0][SLOT_W-1:0] slot
);

  typedef logic [RAILS-1:0][BITS-1:0] rail_bits_t;
  typedef logic [RAILS-1:0][BITS-1:0][T_W-1:0] rail_mag_t;

  // ===========================================================================
  // Reciprocal tables scaled by 4G, RS(f) = round(N / (64 + f))
  // ===========================================================================
  // The factor 4G of the LLR is not a power of two for 16QAM and 64QAM, so it
  // sits in the table, which is read once per block. N = round(512 G) *
  // 2^(s - 2) with the extra shift s keeping every entry at 9 bits. The QPSK
  // table is round(2^14 / (64 + f)).
  localparam int FORMATS = 3;

  // verilog_format: off
  localparam int RECIP_NUMER[FORMATS] = '{16384, 29309, 28602};
  localparam int RECIP_SHIFT[FORMATS] = '{    0,     2,     3};
  // verilog_format: on

  typedef logic [63:0][RT_W-1:0] recip_t;

  function automatic recip_t make_table(input int numer);
    recip_t table_value;
    for (int f = 0; f < 64; f++) begin
      table_value[f] = RT_W'((2 * numer + 64 + f) / (2 * (64 + f)));
    end
    return table_value;
  endfunction

  localparam recip_t RECIP_QPSK = make_table(RECIP_NUMER[0]);
  localparam recip_t RECIP_16 = make_table(RECIP_NUMER[1]);
  localparam recip_t RECIP_64 = make_table(RECIP_NUMER[2]);

  // ===========================================================================
  // Rails and formats
  // ===========================================================================
  // Rail order within a lane: X.re, X.im, Y.re, Y.im
  function automatic logic signed [SYM_W-1:0] rail_value(input sym_blk_t blk, input int l,
                                                         input int c);
    unique case (c)
      0:       return blk[0][l].re;
      1:       return blk[0][l].im;
      2:       return blk[1][l].re;
      default: return blk[1][l].im;
    endcase
  endfunction

  // The unused code 3 is QPSK
  function automatic fmt_e grid_format(input fmt_e value);
    if (value == FMT_16QAM || value == FMT_64QAM) return value;
    return FMT_QPSK;
  endfunction

  function automatic int rail_bits(input fmt_e value);
    unique case (value)
      FMT_16QAM: return 2;
      FMT_64QAM: return 3;
      default:   return 1;
    endcase
  endfunction

  function automatic int recip_shift(input fmt_e value);
    unique case (value)
      FMT_16QAM: return RECIP_SHIFT[1];
      FMT_64QAM: return RECIP_SHIFT[2];
      default:   return RECIP_SHIFT[0];
    endcase
  endfunction

  // Gray label of the decided level, b0 (the sign) in bit 0
  function automatic logic [BITS-1:0] decide_label(input logic signed [SYM_W-1:0] x,
                                                   input fmt_e value);
    logic [2:0] index;
    logic [2:0] gray;
    index = grid_decide(GRID_THRESH, value, int'(x));
    gray  = index ^ (index >> 1);
    unique case (value)
      FMT_16QAM: return {1'b0, gray[0], ~gray[1]};
      FMT_64QAM: return {gray[0], gray[1], ~gray[2]};
      default:   return {2'b00, ~gray[0]};
    endcase
  endfunction

  // Breaks of the max-log pieces at the positive decision thresholds
  typedef logic signed [T_W+1:0] piece_t;

  localparam piece_t BREAK_16 = 115;
  localparam piece_t BREAK_64_1 = 56;
  localparam piece_t BREAK_64_2 = 112;
  localparam piece_t BREAK_64_3 = 168;

  // Max-log magnitudes of b0, b1, b2, each a linear piece chosen by the breaks
  function automatic logic [BITS-1:0][T_W-1:0] magnitude(input logic [MAG_W-1:0] a,
                                                         input fmt_e value);
    piece_t a_s;
    // Every piece is 0 to 1712 in its own region, so the top bits are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    piece_t bit0;
    piece_t bit1;
    piece_t bit2;
    /* verilator lint_on UNUSEDSIGNAL */
    a_s  = (T_W + 2)'(a);
    bit1 = '0;
    bit2 = '0;
    unique case (value)
      FMT_16QAM: begin
        if (a_s < BREAK_16) begin
          bit0 = a_s;
          bit1 = BREAK_16 - a_s;
        end else begin
          bit0 = 2 * a_s - BREAK_16;
          bit1 = a_s - BREAK_16;
        end
      end
      FMT_64QAM: begin
        if (a_s < BREAK_64_1) begin
          bit0 = a_s;
          bit1 = BREAK_64_3 - 2 * a_s;
          bit2 = BREAK_64_1 - a_s;
        end else if (a_s < BREAK_64_2) begin
          bit0 = 2 * a_s - BREAK_64_1;
          bit1 = BREAK_64_2 - a_s;
          bit2 = a_s - BREAK_64_1;
        end else if (a_s < BREAK_64_3) begin
          bit0 = 3 * a_s - BREAK_64_1 - BREAK_64_2;
          bit1 = a_s - BREAK_64_2;
          bit2 = BREAK_64_3 - a_s;
        end else begin
          bit0 = 4 * a_s - BREAK_64_1 - BREAK_64_2 - BREAK_64_3;
          bit1 = 2 * a_s - BREAK_64_2 - BREAK_64_3;
          bit2 = a_s - BREAK_64_3;
        end
      end
      default: begin
        bit0 = a_s;
      end
    endcase
    return {T_W'(bit2), T_W'(bit1), T_W'(bit0)};
  endfunction

  // ===========================================================================
  // Stage 2: magnitude, label and noise exponent
  // ===========================================================================
  logic       [     S-1:0][RAILS-1:0][MAG_W-1:0] mag2;
  rail_bits_t [     S-1:0]                       label2;
  fmt_e                                          fmt2;
  logic       [ EXP_W-1:0]                       exp2;
  logic       [FRAC_W-1:0]                       frac2;

  fmt_e                                          fmt_grid;
  logic       [LEAD_W-1:0]                       lead;
  // Only the six bits below the leading one address the table
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [  NV_W-1:0]                       nv_norm;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    fmt_grid = grid_format(fmt);
    lead     = '0;
    for (int b = 0; b < NV_W; b++) begin
      if (nv[b]) lead = LEAD_W'(b);
    end
    nv_norm = nv << (LEAD_W'(NV_W - 1) - lead);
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
      fmt2  <= fmt_grid;
      exp2  <= EXP_W'(lead) + EXP_W'(recip_shift(fmt_grid));
      frac2 <= nv_norm[NV_W-2-:FRAC_W];
      for (int l = 0; l < S; l++) begin
        for (int c = 0; c < RAILS; c++) begin
          logic signed [SYM_W-1:0] value;
          value = rail_value(r, l, c);
          mag2[l][c]   <= value[SYM_W-1] ? MAG_W'(-value) : MAG_W'(value);
          label2[l][c] <= decide_label(value, fmt_grid);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 3: piecewise magnitudes and table
  // ===========================================================================
  rail_mag_t  [    S-1:0] t3;
  rail_bits_t [    S-1:0] label3;
  fmt_e                   fmt3;
  logic       [EXP_W-1:0] exp3;
  logic       [ RT_W-1:0] recip3;

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      label3 <= label2;
      fmt3   <= fmt2;
      exp3   <= exp2;
      unique case (fmt2)
        FMT_16QAM: recip3 <= RECIP_16[frac2];
        FMT_64QAM: recip3 <= RECIP_64[frac2];
        default:   recip3 <= RECIP_QPSK[frac2];
      endcase
      for (int l = 0; l < S; l++) begin
        for (int c = 0; c < RAILS; c++) t3[l][c] <= magnitude(mag2[l][c], fmt2);
      end
    end
  end

  // ===========================================================================
  // Stage 4: product
  // ===========================================================================
  logic       [    S-1:0][RAILS-1:0][BITS-1:0][PROD_W-1:0] prod4;
  rail_bits_t [    S-1:0]                                  label4;
  fmt_e                                                    fmt4;
  logic       [EXP_W-1:0]                                  exp4;

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      label4 <= label3;
      fmt4   <= fmt3;
      exp4   <= exp3;
      for (int l = 0; l < S; l++) begin
        for (int c = 0; c < RAILS; c++) begin
          for (int b = 0; b < BITS; b++) begin
            prod4[l][c][b] <= PROD_W'(t3[l][c][b]) * PROD_W'(recip3);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 5: rounding offset
  // ===========================================================================
  logic       [    S-1:0][RAILS-1:0][BITS-1:0][PROD_W:0] sum5;
  rail_bits_t [    S-1:0]                                label5;
  fmt_e                                                  fmt5;
  logic       [EXP_W-1:0]                                exp5;
  logic       [ PROD_W:0]                                half;

  always_comb begin
    half = '0;
    if (exp4 >= EXP_W'(2)) half = (PROD_W + 1)'(1) << (exp4 - EXP_W'(2));
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      label5 <= label4;
      fmt5   <= fmt4;
      exp5   <= exp4;
      for (int l = 0; l < S; l++) begin
        for (int c = 0; c < RAILS; c++) begin
          for (int b = 0; b < BITS; b++) begin
            sum5[l][c][b] <= (PROD_W + 1)'(prod4[l][c][b]) + half;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 6: scale and clip
  // ===========================================================================
  logic       [S-1:0][RAILS-1:0][BITS-1:0][LLR_W-2:0] mag6;
  rail_bits_t [S-1:0]                                 label6;
  fmt_e                                               fmt6;

  function automatic logic [LLR_W-2:0] scale_clip(input logic [PROD_W:0] sum,
                                                  input logic [EXP_W-1:0] exponent);
    logic [PROD_W+1:0] scaled;
    if (exponent == '0) scaled = {sum, 1'b0};
    else scaled = (PROD_W + 2)'(sum >> (exponent - 1'b1));
    if (scaled > (PROD_W + 2)'(LLR_MAX)) return (LLR_W - 1)'(LLR_MAX);
    if (scaled == '0) return (LLR_W - 1)'(1);
    return scaled[LLR_W-2:0];
  endfunction

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      label6 <= label5;
      fmt6   <= fmt5;
      for (int l = 0; l < S; l++) begin
        for (int c = 0; c < RAILS; c++) begin
          for (int b = 0; b < BITS; b++) mag6[l][c][b] <= scale_clip(sum5[l][c][b], exp5);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 7: sign and slot layout
  // ===========================================================================
  // LLR of rail c, bit b sits at position c * (m/2) + b of the slot
  function automatic logic [SLOT_W-1:0] place(input logic [RAILS-1:0][BITS-1:0][LLR_W-2:0] mag,
                                              input rail_bits_t label, input fmt_e value);
    logic [SLOT_W-1:0] result;
    logic [ LLR_W-1:0] llr;
    int                width;
    result = '0;
    width  = rail_bits(value);
    for (int c = 0; c < RAILS; c++) begin
      for (int b = 0; b < BITS; b++) begin
        llr = label[c][b] ? -{1'b0, mag[c][b]} : {1'b0, mag[c][b]};
        if (b < width) result[(c*width+b)*LLR_W+:LLR_W] = llr;
      end
    end
    return result;
  endfunction

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int l = 0; l < S; l++) slot[l] <= place(mag6[l], label6[l], fmt6);
    end
  end

endmodule
