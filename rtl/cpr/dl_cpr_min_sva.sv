// =============================================================================
// dl_cpr_min_sva.sv : dl_cpr_min checker, bound into the search
// =============================================================================

module dl_cpr_min_sva
  import dl_pkg::*;
#(
    parameter  int COUNT   = 32,
    parameter  int VALUE_W = 17,
    localparam int INDEX_W = $clog2(COUNT)
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              step,
    input logic [1:0][SYMBOLS-1:0][  COUNT-1:0][VALUE_W-1:0] value,
    input logic [1:0][SYMBOLS-1:0][INDEX_W-1:0]              index
);

  localparam int STAGES = (INDEX_W + 1) / 2;

  // ===========================================================================
  // Inputs of the rows now at the output
  // ===========================================================================
  logic [1:0][SYMBOLS-1:0][COUNT-1:0][VALUE_W-1:0] seen_q [STAGES];
  int                                              filled;

  always_ff @(posedge clk) begin
    if (step) begin
      seen_q[0] <= value;
      for (int s = 1; s < STAGES; s++) seen_q[s] <= seen_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) filled <= 0;
    else if (step && filled < STAGES) filled <= filled + 1;
  end

  // ===========================================================================
  // The index holds a smallest value, and the lowest such index
  // ===========================================================================
  for (genvar p = 0; p < 2; p++) begin : g_pol
    for (genvar n = 0; n < SYMBOLS; n++) begin : g_lane
      for (genvar i = 0; i < COUNT; i++) begin : g_entry
        a_not_larger :
        assert property (@(posedge clk) disable iff (!rst_n) filled == STAGES
            |-> seen_q[STAGES-1][p][n][index[p][n]] <= seen_q[STAGES-1][p][n][i]);

        // The last entry never lies below the chosen index
        if (i < COUNT - 1) begin : g_lower
          a_lowest :
          assert property (@(posedge clk) disable iff (!rst_n) filled == STAGES && INDEX_W'(i) < index[p][n]
              |-> seen_q[STAGES-1][p][n][i] > seen_q[STAGES-1][p][n][index[p][n]]);
        end
      end
    end
  end

endmodule

bind dl_cpr_bps dl_cpr_min_sva #(
    .COUNT  (PHASES),
    .VALUE_W(SUM_W)
) u_min_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .step (step),
    .value(sum),
    .index(index)
);
