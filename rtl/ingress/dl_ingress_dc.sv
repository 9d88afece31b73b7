// =============================================================================
// dl_ingress_dc.sv : per-lane DC offset removal
// =============================================================================

module dl_ingress_dc
  import dl_pkg::*;
  import dl_ingress_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     step,
    input  raw_t     raw    [POLS][LANES][RAILS],
    input  blk_set_t set_in,
    output corr_t    corr   [POLS][LANES][RAILS],
    output blk_set_t set_out
);

  typedef logic signed [DC_ACC_W-1:0] dc_acc_t;
  typedef logic signed [DC_ACC_W+1:0] dc_diff_t;

  raw_t     raw_q  [POLS][LANES][RAILS];
  dc_acc_t  pre_q  [POLS][LANES][RAILS];
  dc_acc_t  mean_q [POLS][LANES][RAILS];
  corr_t    corr_q [POLS][LANES][RAILS];
  blk_set_t set_q1;
  blk_set_t set_q2;

  // ===========================================================================
  // Stage 1: input rails and pre-shifted sample
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_q1 <= '0;
      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          for (int r = 0; r < RAILS; r++) begin
            raw_q[p][l][r] <= '0;
            pre_q[p][l][r] <= '0;
          end
        end
      end
    end else if (step) begin
      set_q1 <= set_in;
      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          for (int r = 0; r < RAILS; r++) begin
            raw_q[p][l][r] <= raw[p][l][r];
            pre_q[p][l][r] <= dc_acc_t'({raw[p][l][r], {DC_FRAC{1'b0}}}) >>> set_in.dc_shift;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: subtract the running mean, then leak it toward the new sample
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_q2 <= '0;
      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          for (int r = 0; r < RAILS; r++) begin
            mean_q[p][l][r] <= '0;
            corr_q[p][l][r] <= '0;
          end
        end
      end
    end else if (step) begin
      set_q2 <= set_q1;
      for (int p = 0; p < POLS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          for (int r = 0; r < RAILS; r++) begin
            corr_q[p][l][r] <= dc_correct(raw_q[p][l][r], mean_q[p][l][r], set_q1.dc_en);
            if (set_q1.valid) begin
              mean_q[p][l][r] <= mean_q[p][l][r] - (mean_q[p][l][r] >>> set_q1.dc_shift)
                  + pre_q[p][l][r];
            end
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
