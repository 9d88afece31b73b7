// =============================================================================
// dl_sincos.sv : pipelined cosine and sine of a phase
// =============================================================================

module dl_sincos
  import dl_pkg::*;
#(
    parameter  bit QUADRANT_STAGE = 1'b1,
    localparam int TRIG_W         = 12,
    localparam int INDEX_W        = 10
) (
    input  logic                     clk,
    input  logic                     step,
    input  phase_t                   phase,
    output logic signed [TRIG_W-1:0] cos_out,
    output logic signed [TRIG_W-1:0] sin_out
);

  localparam int QUARTER = 1 << (INDEX_W - 2);
  localparam int DROP = PHASE_W - INDEX_W;

  // ---------------------------------------------------------------------------
  // Stage 1: table index
  // ---------------------------------------------------------------------------
  logic   [INDEX_W-1:0] index_q;
  phase_t               rounded;

  assign rounded = phase + phase_t'(1 << (DROP - 1));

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
    if (step || CLOCK_GATING) index_q <= INDEX_W'(rounded >> DROP);
  end

  // ---------------------------------------------------------------------------
  // Stage 2: quarter-wave table
  // ---------------------------------------------------------------------------
  logic [        1:0] quadrant;
  logic [       10:0] near_value;
  logic [       10:0] far_value;
  logic [       10:0] near;
  logic [       10:0] far;
  logic [INDEX_W-3:0] offset;
  logic [INDEX_W-2:0] far_index;

  assign offset    = index_q[INDEX_W-3:0];
  assign far_index = (INDEX_W - 1)'(QUARTER) - {1'b0, offset};

  dl_sincos_table u_near (
      .index(9'(offset)),
      .value(near_value)
  );

  dl_sincos_table u_far (
      .index(far_index),
      .value(far_value)
  );

  // Without QUADRANT_STAGE the quadrant is folded in the table stage
  if (QUADRANT_STAGE) begin : g_table_reg
    logic [ 1:0] quadrant_q;
    logic [10:0] near_q;
    logic [10:0] far_q;

    always_ff @(posedge step_clk) begin
      if (step || CLOCK_GATING) begin
        quadrant_q <= index_q[INDEX_W-1:INDEX_W-2];
        near_q     <= near_value;
        far_q      <= far_value;
      end
    end

    assign quadrant = quadrant_q;
    assign near     = near_q;
    assign far      = far_q;
  end else begin : g_table_wire
    assign quadrant = index_q[INDEX_W-1:INDEX_W-2];
    assign near     = near_value;
    assign far      = far_value;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: quadrant
  // ---------------------------------------------------------------------------
  logic signed [TRIG_W-1:0] cos0;
  logic signed [TRIG_W-1:0] sin0;

  assign cos0 = TRIG_W'(near);
  assign sin0 = TRIG_W'(far);

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      unique case (quadrant)
        2'd0: begin
          cos_out <= cos0;
          sin_out <= sin0;
        end
        2'd1: begin
          cos_out <= -sin0;
          sin_out <= cos0;
        end
        2'd2: begin
          cos_out <= -cos0;
          sin_out <= -sin0;
        end
        default: begin
          cos_out <= sin0;
          sin_out <= -cos0;
        end
      endcase
    end
  end

endmodule
