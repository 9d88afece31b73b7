// =============================================================================
// dl_mimo_tree.sv : stepped adder tree, four terms per stage
// =============================================================================

module dl_mimo_tree #(
    parameter int NUM = 8,
    parameter int IN_W = 16,
    parameter int OUT_W = 20,
    localparam int STAGES = ($clog2(NUM) + 1) / 2
) (
    input  logic                              clk,
    input  logic                              step,
    input  logic signed [  NUM-1:0][IN_W-1:0] terms,
    output logic signed [OUT_W-1:0]           sum
);

  // ===========================================================================
  // Stages
  // ===========================================================================
  if (STAGES == 0) begin : g_single
    assign sum = OUT_W'($signed(terms[0]));
  end else begin : g_tree
    for (genvar s = 0; s < STAGES; s++) begin : g_stage
      // Stage s sums ceil(NUM / 4^s) terms
      localparam int INPUTS = (NUM + (1 << (2 * s)) - 1) >> (2 * s);
      localparam int OUTPUTS = (NUM + (1 << (2 * s + 2)) - 1) >> (2 * s + 2);

      logic signed [OUTPUTS-1:0][OUT_W-1:0] node;
      logic signed [ INPUTS-1:0][OUT_W-1:0] feed;

      if (s == 0) begin : g_first
        for (genvar t = 0; t < INPUTS; t++) begin : g_ext
          assign feed[t] = OUT_W'($signed(terms[t]));
        end
      end else begin : g_next
        assign feed = g_stage[s-1].node;
      end

      for (genvar g = 0; g < OUTPUTS; g++) begin : g_group
        localparam int FIRST = 4 * g;
        localparam int LAST = (4 * g + 3 < INPUTS) ? 4 * g + 3 : INPUTS - 1;

        logic signed [OUT_W-1:0] group_sum;

        always_comb begin
          group_sum = '0;
          for (int t = FIRST; t <= LAST; t++) group_sum = group_sum + feed[t];
        end

        always_ff @(posedge clk) begin
          if (step) node[g] <= group_sum;
        end
      end
    end

    assign sum = g_stage[STAGES-1].node[0];
  end

endmodule
