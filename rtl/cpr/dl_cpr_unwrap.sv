// =============================================================================
// dl_cpr_unwrap.sv : quarter-turn unwrap by parallel prefix
// =============================================================================

module dl_cpr_unwrap
  import dl_pkg::*;
#(
    localparam int EST_W = PHASE_W - 2
) (
    input logic clk,
    input logic rst_n,
    input logic step,
    input logic signed [EST_W-1:0] est_in[2][SYMBOLS],
    input logic live_in,
    output phase_t phase[2][SYMBOLS],
    output logic jump[2][SYMBOLS]
);

  localparam int LEVELS = $clog2(SYMBOLS);
  localparam logic signed [EST_W:0] EIGHTH = (EST_W + 1)'(1 << (EST_W - 1));

  // ===========================================================================
  // Stage 1: raw estimate and quadrant steps
  // ===========================================================================
  logic signed [EST_W-1:0] est_q    [2] [SYMBOLS];
  logic signed [EST_W-1:0] last_q   [2];
  logic        [      1:0] delta_q  [2] [SYMBOLS];
  logic                    live_q;

  // The pipeline registers load on the step, so their clock is gated
  logic                    step_clk;

  dl_clkgate u_step_gate (
      .clk    (clk),
      .en     (step),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          logic signed [EST_W:0] gap;
          gap = (EST_W + 1)'(est_in[p][n]) - (EST_W + 1)'((n == 0) ? last_q[p] : est_in[p][n-1]);
          est_q[p][n] <= est_in[p][n];
          if (gap >= EIGHTH) delta_q[p][n] <= 2'b11;
          else if (gap < -EIGHTH) delta_q[p][n] <= 2'b01;
          else delta_q[p][n] <= 2'b00;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= '{default: '0};
      live_q <= 1'b0;
    end else if (step) begin
      live_q <= live_in;
      if (live_in) begin
        for (int p = 0; p < 2; p++) last_q[p] <= est_in[p][SYMBOLS-1];
      end
    end
  end

  // ===========================================================================
  // Stage 2: quadrant count by parallel prefix
  // ===========================================================================
  logic [1:0] scan[2][LEVELS+1][SYMBOLS];
  logic [1:0] count[2][SYMBOLS];
  logic [1:0] carry_q[2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int n = 0; n < SYMBOLS; n++) scan[p][0][n] = delta_q[p][n];
      for (int l = 0; l < LEVELS; l++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          if (n >= (1 << l)) scan[p][l+1][n] = scan[p][l][n] + scan[p][l][n-(1<<l)];
          else scan[p][l+1][n] = scan[p][l][n];
        end
      end
      for (int n = 0; n < SYMBOLS; n++) count[p][n] = carry_q[p] + scan[p][LEVELS][n];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_q <= '{default: '0};
    end else if (step && live_q) begin
      for (int p = 0; p < 2; p++) carry_q[p] <= count[p][SYMBOLS-1];
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          phase[p][n] <= phase_t'(est_q[p][n]) + {count[p][n], {(PHASE_W - 2) {1'b0}}};
          jump[p][n]  <= (delta_q[p][n] != 2'b00);
        end
      end
    end
  end

endmodule
