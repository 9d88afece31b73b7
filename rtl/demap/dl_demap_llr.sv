// =============================================================================
// dl_demap_llr.sv : QPSK max-log LLRs scaled by inverse noise
// =============================================================================

module dl_demap_llr
  import dl_pkg::*;
#(
    localparam int S       = SYMBOLS,
    localparam int COMP    = 4,
    localparam int MAG_W   = SYM_W,
    localparam int RT_W    = 9,
    localparam int FRAC_W  = 6,
    localparam int EXP_W   = 4,
    localparam int PROD_W  = MAG_W + RT_W,
    localparam int LLR_MAX = 15
) (
    input  logic                                     clk,
    input  logic                                     step,
    input  sym_blk_t                                 r,
    input  logic     [NV_W-1:0]                      nv,
    output logic     [   S-1:0][COMP-1:0][LLR_W-1:0] llr
);

  // ===========================================================================
  // Reciprocal table, RT(f) = round(2^14 / (64 + f))
  // ===========================================================================
  function automatic logic [63:0][RT_W-1:0] make_table();
    logic [63:0][RT_W-1:0] table_value;
    for (int f = 0; f < 64; f++) begin
      table_value[f] = RT_W'((2 * 16384 + 64 + f) / (2 * (64 + f)));
    end
    return table_value;
  endfunction

  localparam logic [63:0][RT_W-1:0] RECIP = make_table();

  // Component order within a lane: X.re, X.im, Y.re, Y.im
  function automatic logic signed [SYM_W-1:0] component(input sym_blk_t blk, input int l,
                                                        input int c);
    unique case (c)
      0:       return blk[0][l].re;
      1:       return blk[0][l].im;
      2:       return blk[1][l].re;
      default: return blk[1][l].im;
    endcase
  endfunction

  // ===========================================================================
  // Stage 2: magnitude, sign and noise exponent
  // ===========================================================================
  logic [     S-1:0][COMP-1:0][MAG_W-1:0] mag2;
  logic [     S-1:0][COMP-1:0]            neg2;
  logic [ EXP_W-1:0]                      exp2;
  logic [FRAC_W-1:0]                      frac2;

  logic [ EXP_W-1:0]                      lead;
  // Only the six bits below the leading one address the table
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  NV_W-1:0]                      nv_norm;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    lead = '0;
    for (int b = 0; b < NV_W; b++) begin
      if (nv[b]) lead = EXP_W'(b);
    end
    nv_norm = nv << (EXP_W'(NV_W - 1) - lead);
  end

  always_ff @(posedge clk) begin
    if (step) begin
      exp2  <= lead;
      frac2 <= nv_norm[NV_W-2-:FRAC_W];
      for (int l = 0; l < S; l++) begin
        for (int c = 0; c < COMP; c++) begin
          logic signed [SYM_W-1:0] value;
          value = component(r, l, c);
          neg2[l][c] <= value[SYM_W-1];
          mag2[l][c] <= value[SYM_W-1] ? MAG_W'(-value) : MAG_W'(value);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 3: table
  // ===========================================================================
  logic [    S-1:0][COMP-1:0][MAG_W-1:0] mag3;
  logic [    S-1:0][COMP-1:0]            neg3;
  logic [EXP_W-1:0]                      exp3;
  logic [ RT_W-1:0]                      recip3;

  always_ff @(posedge clk) begin
    if (step) begin
      mag3   <= mag2;
      neg3   <= neg2;
      exp3   <= exp2;
      recip3 <= RECIP[frac2];
    end
  end

  // ===========================================================================
  // Stage 4: product
  // ===========================================================================
  logic [    S-1:0][COMP-1:0][PROD_W-1:0] prod4;
  logic [    S-1:0][COMP-1:0]             neg4;
  logic [EXP_W-1:0]                       exp4;

  always_ff @(posedge clk) begin
    if (step) begin
      neg4 <= neg3;
      exp4 <= exp3;
      for (int l = 0; l < S; l++) begin
        for (int c = 0; c < COMP; c++) begin
          prod4[l][c] <= PROD_W'(mag3[l][c]) * PROD_W'(recip3);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 5: rounding offset
  // ===========================================================================
  logic [    S-1:0][COMP-1:0][PROD_W:0] sum5;
  logic [    S-1:0][COMP-1:0]           neg5;
  logic [EXP_W-1:0]                     exp5;
  logic [ PROD_W:0]                     half;

  always_comb begin
    half = '0;
    if (exp4 >= EXP_W'(2)) half = (PROD_W + 1)'(1) << (exp4 - EXP_W'(2));
  end

  always_ff @(posedge clk) begin
    if (step) begin
      neg5 <= neg4;
      exp5 <= exp4;
      for (int l = 0; l < S; l++) begin
        for (int c = 0; c < COMP; c++) begin
          sum5[l][c] <= (PROD_W + 1)'(prod4[l][c]) + half;
        end
      end
    end
  end

  // ===========================================================================
  // Stage 6: scale and clip
  // ===========================================================================
  logic [S-1:0][COMP-1:0][LLR_W-2:0] mag6;
  logic [S-1:0][COMP-1:0]            neg6;

  function automatic logic [LLR_W-2:0] scale_clip(input logic [PROD_W:0] sum,
                                                  input logic [EXP_W-1:0] exponent);
    logic [PROD_W+1:0] scaled;
    if (exponent == '0) scaled = {sum, 1'b0};
    else scaled = (PROD_W + 2)'(sum >> (exponent - 1'b1));
    if (scaled > (PROD_W + 2)'(LLR_MAX)) return (LLR_W - 1)'(LLR_MAX);
    if (scaled == '0) return (LLR_W - 1)'(1);
    return scaled[LLR_W-2:0];
  endfunction

  always_ff @(posedge clk) begin
    if (step) begin
      neg6 <= neg5;
      for (int l = 0; l < S; l++) begin
        for (int c = 0; c < COMP; c++) begin
          mag6[l][c] <= scale_clip(sum5[l][c], exp5);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 7: sign
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (step) begin
      for (int l = 0; l < S; l++) begin
        for (int c = 0; c < COMP; c++) begin
          llr[l][c] <= neg6[l][c] ? -{1'b0, mag6[l][c]} : {1'b0, mag6[l][c]};
        end
      end
    end
  end

endmodule
