// =============================================================================
// dl_mon_sum.sv : step-enabled pipelined adder tree
// =============================================================================

module dl_mon_sum #(
    parameter int N      = 4,
    parameter int IN_W   = 8,
    parameter int OUT_W  = 12,
    parameter bit SIGNED = 1'b0
) (
    input  logic                       clk,
    input  logic                       step,
    input  logic [    N-1:0][IN_W-1:0] in,
    output logic [OUT_W-1:0]           sum
);

  // Two adder levels per register stage, so the latency is ceil(LEVELS/2).
  localparam int LEVELS = $clog2(N);
  localparam int WIDTH = 1 << LEVELS;

  // ---------------------------------------------------------------------------
  // Level 0: extended inputs, padded to a power of two
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0][OUT_W-1:0] level0;

  always_comb begin
    level0 = '0;
    for (int i = 0; i < N; i++) begin
      if (SIGNED) level0[i] = OUT_W'(signed'(in[i]));
      else level0[i] = OUT_W'(in[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Adder levels
  // ---------------------------------------------------------------------------
  // The tree registers load on the step, so their clock is gated
  logic step_clk;

  dl_clkgate u_step_gate (
      .clk    (clk),
      .en     (step),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  for (genvar l = 1; l <= LEVELS; l++) begin : g_level
    localparam int COUNT = WIDTH >> l;
    localparam bit REG = (l % 2 == 0) || (l == LEVELS);

    logic [COUNT-1:0][OUT_W-1:0] pair_sum;
    logic [COUNT-1:0][OUT_W-1:0] value;

    if (l == 1) begin : g_first
      always_comb begin
        for (int i = 0; i < COUNT; i++) pair_sum[i] = level0[2*i] + level0[2*i+1];
      end
    end else begin : g_next
      always_comb begin
        for (int i = 0; i < COUNT; i++) begin
          pair_sum[i] = g_level[l-1].value[2*i] + g_level[l-1].value[2*i+1];
        end
      end
    end

    if (REG) begin : g_reg
      // The gated build leaves the enable to the gate
      always_ff @(posedge step_clk) begin
        if (step || dl_pkg::CLOCK_GATING) value <= pair_sum;
      end
    end else begin : g_comb
      assign value = pair_sum;
    end
  end

  assign sum = g_level[LEVELS].value[0];

endmodule
