// =============================================================================
// dl_step_delay.sv : step-enabled delay line of a fixed depth
// =============================================================================

module dl_step_delay #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 1,
    parameter bit CLEAR = 1'b0
) (
    input  logic             clk,
    // Only the clearing variant reads the reset.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             step,
    input  logic [WIDTH-1:0] din,
    output logic [WIDTH-1:0] dout
);

  if (DEPTH == 0) begin : g_wire
    assign dout = din;
  end else begin : g_regs
    logic [DEPTH-1:0][WIDTH-1:0] line_q;

    // Sideband and per-block settings are cleared by reset, block data is not
    if (CLEAR) begin : g_clear
      logic line_clk;

      dl_clkgate u_line_gate (
          .clk    (clk),
          .en     (step || !rst_n),
          .test_en(1'b0),
          .gclk   (line_clk)
      );

      // The gated build leaves the enable to the gate
      always_ff @(posedge line_clk) begin
        if (!rst_n) begin
          for (int i = 0; i < DEPTH; i++) line_q[i] <= '0;
        end else if (step || dl_pkg::CLOCK_GATING) begin
          line_q[0] <= din;
          for (int i = 1; i < DEPTH; i++) line_q[i] <= line_q[i-1];
        end
      end
    end else begin : g_keep
      logic line_clk;

      dl_clkgate u_line_gate (
          .clk    (clk),
          .en     (step),
          .test_en(1'b0),
          .gclk   (line_clk)
      );

      // The gated build leaves the enable to the gate
      always_ff @(posedge line_clk) begin
        if (step || dl_pkg::CLOCK_GATING) begin
          line_q[0] <= din;
          for (int i = 1; i < DEPTH; i++) line_q[i] <= line_q[i-1];
        end
      end
    end

    assign dout = line_q[DEPTH-1];
  end

endmodule
