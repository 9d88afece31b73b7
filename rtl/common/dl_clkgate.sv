// =============================================================================
// dl_clkgate.sv : clock gate wrapper
// =============================================================================

module dl_clkgate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

  // Behavioral model: enable latched while the clock is low.
  logic en_latched;

  always_latch begin
    if (!clk) en_latched = en | test_en;
  end

  assign gclk = clk & en_latched;

endmodule
