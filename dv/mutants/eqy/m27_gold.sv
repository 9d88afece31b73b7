// =============================================================================
// m27_gold.sv : dl_grad tree depth, gold side of mutant M27
// =============================================================================

module m27_tree
  import dl_pkg::*;
(
    output logic [7:0] stages
);

  function automatic int tree_latency(input int count);
    int stages;
    int left;
    stages = 0;
    left   = count;
    while (left > 1) begin
      left   = (left + 3) / 4;
      stages = stages + 1;
    end
    return stages;
  endfunction

  assign stages = 8'(tree_latency(SYMBOLS));

endmodule
