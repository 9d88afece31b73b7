// =============================================================================
// dl_cordic_vec.sv : pipelined vectoring CORDIC, angle of a vector
// =============================================================================

module dl_cordic_vec
  import dl_pkg::*;
#(
    parameter  int VEC_W  = 27,
    localparam int NORM_B = 16,
    localparam int ITERS  = 14,
    localparam int CW     = NORM_B + 4,
    localparam int LEN_W  = $clog2(VEC_W + 1)
) (
    input  logic                    clk,
    input  logic                    step,
    input  logic signed [VEC_W-1:0] x_in,
    input  logic signed [VEC_W-1:0] y_in,
    output phase_t                  angle
);

  localparam int STAGES = ITERS / 2;

  // Arctangent of 2^-i in 2^-16 turn, rounded
  localparam phase_t ATAN[ITERS] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1
  };

  // ---------------------------------------------------------------------------
  // Stage 1: normalization shift
  // ---------------------------------------------------------------------------
  logic        [VEC_W-1:0] magnitude;
  logic        [LEN_W-1:0] length;
  logic signed [VEC_W-1:0] x_q;
  logic signed [VEC_W-1:0] y_q;
  logic        [LEN_W-1:0] shift_q;

  assign magnitude = (x_in ^ {VEC_W{x_in[VEC_W-1]}}) | (y_in ^ {VEC_W{y_in[VEC_W-1]}});

  always_comb begin
    length = '0;
    for (int i = 0; i < VEC_W; i++) begin
      if (magnitude[i]) length = LEN_W'(i + 1);
    end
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
    if (step || CLOCK_GATING) begin
      x_q     <= x_in;
      y_q     <= y_in;
      shift_q <= (length > LEN_W'(NORM_B)) ? length - LEN_W'(NORM_B) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: shift and half-turn fold
  // ---------------------------------------------------------------------------
  logic signed [CW-1:0] x_norm;
  logic signed [CW-1:0] y_norm;
  logic signed [CW-1:0] x_fold_q;
  logic signed [CW-1:0] y_fold_q;
  phase_t               angle_fold_q;

  assign x_norm = CW'(x_q >>> shift_q);
  assign y_norm = CW'(y_q >>> shift_q);

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      if (x_norm < 0) begin
        x_fold_q     <= -x_norm;
        y_fold_q     <= -y_norm;
        angle_fold_q <= phase_t'(1 << (PHASE_W - 1));
      end else begin
        x_fold_q     <= x_norm;
        y_fold_q     <= y_norm;
        angle_fold_q <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 3 and on: two iterations per stage
  // ---------------------------------------------------------------------------
  logic signed [CW-1:0] x_stage[STAGES+1];
  logic signed [CW-1:0] y_stage[STAGES+1];
  phase_t               a_stage[STAGES+1];

  assign x_stage[0] = x_fold_q;
  assign y_stage[0] = y_fold_q;
  assign a_stage[0] = angle_fold_q;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic signed [CW-1:0] x_mid;
    logic signed [CW-1:0] y_mid;
    phase_t               a_mid;
    logic signed [CW-1:0] x_end;
    logic signed [CW-1:0] y_end;
    phase_t               a_end;

    localparam int FIRST = 2 * stage;
    localparam int SECOND = 2 * stage + 1;

    always_comb begin
      if (y_stage[stage] >= 0) begin
        x_mid = x_stage[stage] + (y_stage[stage] >>> FIRST);
        y_mid = y_stage[stage] - (x_stage[stage] >>> FIRST);
        a_mid = a_stage[stage] + ATAN[FIRST];
      end else begin
        x_mid = x_stage[stage] - (y_stage[stage] >>> FIRST);
        y_mid = y_stage[stage] + (x_stage[stage] >>> FIRST);
        a_mid = a_stage[stage] - ATAN[FIRST];
      end

      if (y_mid >= 0) begin
        x_end = x_mid + (y_mid >>> SECOND);
        y_end = y_mid - (x_mid >>> SECOND);
        a_end = a_mid + ATAN[SECOND];
      end else begin
        x_end = x_mid - (y_mid >>> SECOND);
        y_end = y_mid + (x_mid >>> SECOND);
        a_end = a_mid - ATAN[SECOND];
      end
    end

    logic signed [CW-1:0] x_q2;
    logic signed [CW-1:0] y_q2;
    phase_t               a_q2;

    always_ff @(posedge step_clk) begin
      if (step || CLOCK_GATING) begin
        x_q2 <= x_end;
        y_q2 <= y_end;
        a_q2 <= a_end;
      end
    end

    assign x_stage[stage+1] = x_q2;
    assign y_stage[stage+1] = y_q2;
    assign a_stage[stage+1] = a_q2;
  end

  assign angle = a_stage[STAGES];

endmodule
