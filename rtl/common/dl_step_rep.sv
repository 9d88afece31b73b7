// =============================================================================
// dl_step_rep.sv : replicated registered block step
// =============================================================================

module dl_step_rep #(
    parameter int COPIES = 4
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              step_next,
    output logic [COPIES-1:0] step
);

  // One flop per consumer to bound the fanout of each copy. Every copy is
  // kept, because synthesis would otherwise merge the copies into one flop.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) step[copy] <= 1'b0;
      else step[copy] <= step_next;
    end
  end

endmodule
