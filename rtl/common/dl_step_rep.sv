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

  // One flop per consumer to bound the fanout of each copy.
  (* keep *) logic [COPIES-1:0] step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) step_q <= '0;
    else step_q <= {COPIES{step_next}};
  end

  assign step = step_q;

endmodule
