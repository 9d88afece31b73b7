// =============================================================================
// dl_foe_tree.sv : three-stage adder tree of four-input adds
// =============================================================================

module dl_foe_tree #(
    parameter int COUNT = 64,
    parameter int IN_W  = 21,
    parameter int OUT_W = 28
) (
    input  logic                    clk,
    input  logic                    step,
    input  logic signed [ IN_W-1:0] in   [COUNT],
    output logic signed [OUT_W-1:0] total
);

  localparam int GROUP = 4;
  localparam int N1 = (COUNT + GROUP - 1) / GROUP;
  localparam int N2 = (N1 + GROUP - 1) / GROUP;

  typedef logic signed [OUT_W-1:0] sum_t;

  function automatic sum_t add4(input sum_t a, input sum_t b, input sum_t c, input sum_t d);
    return (a + b) + (c + d);
  endfunction

  sum_t wide   [N1*GROUP];
  sum_t level1_q[N2*GROUP];
  sum_t level2_q[GROUP];

  always_comb begin
    for (int i = 0; i < N1 * GROUP; i++) wide[i] = (i < COUNT) ? OUT_W'(in[i]) : '0;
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
    if (step || dl_pkg::CLOCK_GATING) begin
      for (int g = 0; g < N2 * GROUP; g++) begin
        if (g < N1) level1_q[g] <= add4(wide[4*g], wide[4*g+1], wide[4*g+2], wide[4*g+3]);
        else level1_q[g] <= '0;
      end
      for (int g = 0; g < GROUP; g++) begin
        if (g < N2) begin
          level2_q[g] <= add4(level1_q[4*g], level1_q[4*g+1], level1_q[4*g+2], level1_q[4*g+3]);
        end else begin
          level2_q[g] <= '0;
        end
      end
      total <= add4(level2_q[0], level2_q[1], level2_q[2], level2_q[3]);
    end
  end

endmodule
