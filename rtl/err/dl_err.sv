// =============================================================================
// dl_err.sv : CMA error rotated into the equalizer frame
// =============================================================================

module dl_err
  import dl_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
          dl_cpr_if.dst  cpr,
          dl_err_if.src  err,
          dl_cfg_if.unit cfg_if,
          dl_ctl_if.sym  ctl
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================
  localparam int SQ_W = 2 * SYM_W;
  localparam int DEV_W = 15;
  localparam int U_W = SYM_W + DEV_W;
  localparam int TRIG_W = 10;
  localparam int ROT_W = U_W + TRIG_W;
  localparam int V_W = ROT_W + 1;
  localparam int POWER_SHIFT = 6;
  localparam int ERR_SHIFT = 18;
  localparam int STAGES = 6;

  typedef logic signed [TRIG_W-1:0] trig_t;

  // ===========================================================================
  // Configuration and valid
  // ===========================================================================
  // Only the CMA radius of the set is used here
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t cfg_active;
  logic cfg_applied;
  /* verilator lint_on UNUSEDSIGNAL */

  dl_cfg_stage #(
      .SAMPLE(1'b0)
  ) u_cfg (
      .clk      (clk),
      .rst_n    (rst_n),
      .step     (cpr.step && cpr.sb.live),
      .seq      (cpr.sb.seq),
      .start_cnt(2'd0),
      .cfg_if   (cfg_if),
      .active   (cfg_active),
      .applied  (cfg_applied)
  );

  seq_t seq_pipe  [STAGES];
  logic valid_pipe[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < STAGES; k++) seq_pipe[k] <= '0;
    end else if (cpr.step) begin
      seq_pipe[0] <= cpr.sb.seq;
      for (int k = 1; k < STAGES; k++) seq_pipe[k] <= seq_pipe[k-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < STAGES; k++) valid_pipe[k] <= 1'b0;
    end else if (cpr.step) begin
      valid_pipe[0] <= ctl.eq_run && cpr.sb.live;
      for (int k = 1; k < STAGES; k++) valid_pipe[k] <= valid_pipe[k-1];
    end
  end

  // ===========================================================================
  // Stage 1: input and phase index
  // ===========================================================================
  sym_blk_t                         r1;
  logic     [1:0][SYMBOLS-1:0][7:0] index1;

  always_ff @(posedge clk) begin
    if (cpr.step) begin
      r1 <= cpr.r;
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          index1[i][n] <= 8'((cpr.theta[i][n] + phase_t'(128)) >> 8);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: squares and rotation table
  // ===========================================================================
  sym_blk_t                               r2;
  logic     [ 1:0][SYMBOLS-1:0][SQ_W-1:0] sq_re2;
  logic     [ 1:0][SYMBOLS-1:0][SQ_W-1:0] sq_im2;
  trig_t    [ 1:0][SYMBOLS-1:0]           cos2;
  trig_t    [ 1:0][SYMBOLS-1:0]           sin2;
  trig_t    [ 1:0][SYMBOLS-1:0]           cos_table;
  trig_t    [ 1:0][SYMBOLS-1:0]           sin_table;
  logic     [11:0]                        radius2;

  for (genvar i = 0; i < 2; i++) begin : g_trig_out
    for (genvar n = 0; n < SYMBOLS; n++) begin : g_trig_sym
      dl_err_trig u_trig (
          .index (index1[i][n]),
          .cosine(cos_table[i][n]),
          .sine  (sin_table[i][n])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (cpr.step) begin
      r2      <= r1;
      cos2    <= cos_table;
      sin2    <= sin_table;
      radius2 <= cfg_active.cma_radius;
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          sq_re2[i][n] <= SQ_W'(r1[i][n].re * r1[i][n].re);
          sq_im2[i][n] <= SQ_W'(r1[i][n].im * r1[i][n].im);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 3: modulus deviation
  // ===========================================================================
  sym_blk_t                                  r3;
  trig_t       [1:0][SYMBOLS-1:0]            cos3;
  trig_t       [1:0][SYMBOLS-1:0]            sin3;
  logic signed [1:0][SYMBOLS-1:0][DEV_W-1:0] dev3;

  logic        [1:0][SYMBOLS-1:0][   SQ_W:0] power2;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int n = 0; n < SYMBOLS; n++) begin
        power2[i][n] = (SQ_W + 1)'(sq_re2[i][n]) + (SQ_W + 1)'(sq_im2[i][n]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cpr.step) begin
      r3   <= r2;
      cos3 <= cos2;
      sin3 <= sin2;
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          dev3[i][n] <= DEV_W'(power2[i][n] >> POWER_SHIFT) - DEV_W'(radius2);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 4: CMA error
  // ===========================================================================
  trig_t [1:0][SYMBOLS-1:0] cos4;
  trig_t [1:0][SYMBOLS-1:0] sin4;
  logic signed [1:0][SYMBOLS-1:0][U_W-1:0] u_re4;
  logic signed [1:0][SYMBOLS-1:0][U_W-1:0] u_im4;

  always_ff @(posedge clk) begin
    if (cpr.step) begin
      cos4 <= cos3;
      sin4 <= sin3;
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          u_re4[i][n] <= U_W'(r3[i][n].re * $signed(dev3[i][n]));
          u_im4[i][n] <= U_W'(r3[i][n].im * $signed(dev3[i][n]));
        end
      end
    end
  end

  // ===========================================================================
  // Stage 5: rotation products
  // ===========================================================================
  logic signed [1:0][SYMBOLS-1:0][ROT_W-1:0] re_cos5;
  logic signed [1:0][SYMBOLS-1:0][ROT_W-1:0] im_sin5;
  logic signed [1:0][SYMBOLS-1:0][ROT_W-1:0] re_sin5;
  logic signed [1:0][SYMBOLS-1:0][ROT_W-1:0] im_cos5;

  always_ff @(posedge clk) begin
    if (cpr.step) begin
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          re_cos5[i][n] <= ROT_W'($signed(u_re4[i][n]) * $signed(cos4[i][n]));
          im_sin5[i][n] <= ROT_W'($signed(u_im4[i][n]) * $signed(sin4[i][n]));
          re_sin5[i][n] <= ROT_W'($signed(u_re4[i][n]) * $signed(sin4[i][n]));
          im_cos5[i][n] <= ROT_W'($signed(u_im4[i][n]) * $signed(cos4[i][n]));
        end
      end
    end
  end

  // ===========================================================================
  // Stage 6: round and saturate
  // ===========================================================================
  localparam logic signed [V_W-1:0] HALF = V_W'(1) <<< (ERR_SHIFT - 1);
  localparam int SCALED_W = V_W - ERR_SHIFT;
  localparam logic signed [SCALED_W-1:0] ERR_MAX = SCALED_W'((1 << (ERR_W - 1)) - 1);
  localparam logic signed [SCALED_W-1:0] ERR_MIN = -SCALED_W'(1 << (ERR_W - 1));

  function automatic logic signed [ERR_W-1:0] round_sat(input logic signed [V_W-1:0] value);
    logic signed [SCALED_W-1:0] scaled;
    scaled = SCALED_W'((value + HALF) >>> ERR_SHIFT);
    if (scaled > ERR_MAX) return ERR_MAX[ERR_W-1:0];
    if (scaled < ERR_MIN) return ERR_MIN[ERR_W-1:0];
    return scaled[ERR_W-1:0];
  endfunction

  err_t [1:0][SYMBOLS-1:0] e6;

  always_ff @(posedge clk) begin
    if (cpr.step) begin
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          e6[i][n].re <= round_sat(V_W'($signed(re_cos5[i][n])) - V_W'($signed(im_sin5[i][n])));
          e6[i][n].im <= round_sat(V_W'($signed(re_sin5[i][n])) + V_W'($signed(im_cos5[i][n])));
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign err.e     = e6;
  assign err.seq   = seq_pipe[STAGES-1];
  assign err.valid = valid_pipe[STAGES-1];

  // Every mode takes the CMA error until RDE and DD-LMS are built.
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{ctl.err_mode};
  // verilator lint_on UNUSEDSIGNAL

endmodule
