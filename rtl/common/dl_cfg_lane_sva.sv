// =============================================================================
// dl_cfg_lane_sva.sv : dl_cfg_lane checker, bound into every instance
// =============================================================================

module dl_cfg_lane_sva
  import dl_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    pend,
    input logic [1:0][SYMBOLS-1:0] take
);

  // ===========================================================================
  // Nothing is taken without a pending commit
  // ===========================================================================
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !pend |-> take == '0);

  // ===========================================================================
  // Within a block the new setting runs from one lane to the last
  // ===========================================================================
  for (genvar o = 0; o < 2; o++) begin : g_out
    for (genvar l = 1; l < SYMBOLS; l++) begin : g_lane
      a_lane_order :
      assert property (@(posedge clk) disable iff (!rst_n) take[o][l-1] |-> take[o][l]);
    end
  end

  c_inside_block :
  cover property (@(posedge clk) disable iff (!rst_n) take[0][0] != take[0][SYMBOLS-1] ||
      take[1][0] != take[1][SYMBOLS-1]);

endmodule

bind dl_cfg_lane dl_cfg_lane_sva u_cfg_lane_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .pend (cfg_if.pend),
    .take (take)
);
