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
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          for (int i = 0; i < DEPTH; i++) line_q[i] <= '0;
        end else if (step) begin
          line_q[0] <= din;
          for (int i = 1; i < DEPTH; i++) line_q[i] <= line_q[i-1];
        end
      end
    end else begin : g_keep
      always_ff @(posedge clk) begin
        if (step) begin
          line_q[0] <= din;
          for (int i = 1; i < DEPTH; i++) line_q[i] <= line_q[i-1];
        end
      end
    end

    assign dout = line_q[DEPTH-1];
  end

endmodule
