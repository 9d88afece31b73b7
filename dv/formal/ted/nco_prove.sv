// =============================================================================
// nco_prove.sv : proof harness for the timing NCO bounds
// =============================================================================

module nco_prove
  import dl_pkg::*;
  import dl_ted_pkg::*;
(
    input logic  clk,
    input logic  step,
    input step_t step_size
);

  logic                             rst_n = 1'b0;
  logic [    CNT_W-1:0]             count;
  logic                             on_time;
  logic [ITP_LANES-1:0][BASE_W-1:0] base;
  logic [ITP_LANES-1:0][  MU_W-1:0] mu;

  // Reset in the first cycle only
  always_ff @(posedge clk) rst_n <= 1'b1;

  // Any step inside the clamp range, changing in any step
  always_comb begin
    assume (step_size >= step_t'(STEP_MIN) && step_size <= step_t'(STEP_MAX));
  end

  dl_ted_nco u_nco (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (step),
      .step_size(step_size),
      .count    (count),
      .on_time  (on_time),
      .base     (base),
      .mu       (mu)
  );

  // ===========================================================================
  // Bounds that dl_interp relies on
  // ===========================================================================
  always_comb begin
    if (rst_n) begin
      assert (u_nco.residual <= (res_t'(2) << NCO_FRAC));
      if (u_nco.started)
        assert (count >= CNT_W'(CNT_LO) && count <= CNT_W'(LANES + 1));
        else assert (count == '0);
      for (int m = 0; m < ITP_LANES; m++) begin
        if (CNT_W'(m) < count) begin
          assert (int'(base[m]) <= (5 * m) / 4 + 2 && int'(base[m]) <= LANES - 1);
          assert (int'(base[m]) + 1 >= m);
          if (m > 0) assert (base[m] >= base[m-1]);
        end else begin
          assert (base[m] == '0 && mu[m] == '0);
        end
      end
    end
  end

endmodule
