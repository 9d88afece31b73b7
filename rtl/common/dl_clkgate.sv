// =============================================================================
// dl_clkgate.sv : clock gate wrapper
// =============================================================================

module dl_clkgate
  import dl_pkg::*;
(
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

  if (CLOCK_GATING) begin : g_gate
`ifdef DL_ICG_ASAP7
    // Integrated clock-gate cell of the ASAP7 library, set by the synthesis flow
    ICGx1_ASAP7_75t_R u_icg (
        .CLK (clk),
        .ENA (en),
        .SE  (test_en),
        .GCLK(gclk)
    );
`else
    // Behavioral model: enable latched while the clock is low.
    logic en_latched;

    always_latch begin
      if (!clk) en_latched = en | test_en;
    end

    assign gclk = clk & en_latched;
`endif
  end else begin : g_pass
    // The ungated build runs every bank on the clock and keeps its enable
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_enable;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_enable = en | test_en;
    assign gclk = clk;
  end

endmodule
