// =============================================================================
// dl_grad_sing.sv : singularity detection and Y filter mirror
// =============================================================================

module dl_grad_sing
  import dl_pkg::*;
#(
    localparam int TAP_IDX_W = $clog2(MAX_TAPS + 1),
    localparam int ENERGY_W  = 2 * TAP_W + 1
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              step,
    input  seq_t                                              tag,
    input  logic                                              tag_valid,
    input  logic                                              enable,
    input  logic  [          7:0]                             thresh,
    input  logic  [TAP_IDX_W-1:0]                             num_taps,
    input  taps_t                                             held_taps,
    input  logic  [          1:0][MAX_TAPS-1:0][ENERGY_W-1:0] x_energy,
    input  tap_t  [          1:0][MAX_TAPS-1:0]               x_taps,
    input  logic  [ MAX_TAPS-1:0]                             window,
    output logic                                              due,
    output logic  [TAP_IDX_W-1:0]                             ref_tap,
    output tap_t  [          1:0][MAX_TAPS-1:0]               y_mirror,
    output logic                                              issue,
    output seq_t                                              issue_target
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int CENTRE = MAX_TAPS / 2;
  localparam int DECIDE_STAGE = 8;
  localparam int REBUILD_LEAD = 10;
  localparam int PERSIST = 4;
  localparam int SUM_W = TAP_W + $clog2(MAX_TAPS);
  localparam int PROD_W = 2 * SUM_W;
  localparam int DET_W = PROD_W + 2;
  localparam int SQUARE_W = PROD_W;
  localparam int POWER_W = SQUARE_W + 3;
  localparam int MAG_W = DET_W;
  localparam int CMP_W = POWER_W + 8 + 1;
  localparam int SUM_TREE = tree_latency(MAX_TAPS);
  localparam int SUM_PAD = 3 - SUM_TREE;
  localparam int CANDIDATES = MAX_TAPS / 2;
  localparam int LEVELS = $clog2(CANDIDATES);
  localparam int SLOTS = 2 ** LEVELS;
  localparam int EX_W = ENERGY_W + 1;
  localparam int REF_PAD = DECIDE_STAGE - 3 - LEVELS;

  if (SUM_PAD < 0 || REF_PAD < 0 || CENTRE % 2 != 0) begin : g_latency_check
    $error("dl_grad_sing pipeline does not fit its decision stage");
  end

  typedef struct packed {
    seq_t                 tag;
    logic                 valid;
    logic                 enable;
    logic [7:0]           thresh;
    logic [TAP_IDX_W-1:0] num_taps;
  } meta_t;

  typedef struct packed {
    logic                 valid;
    logic [EX_W-1:0]      energy;
    logic [TAP_IDX_W-1:0] index;
  } cand_t;

  // ===========================================================================
  // Evaluation settings per stage
  // ===========================================================================
  meta_t meta_pipe[DECIDE_STAGE];
  logic  busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < DECIDE_STAGE; k++) meta_pipe[k] <= '0;
    end else if (step) begin
      meta_pipe[0] <= '{
          tag: tag,
          valid: tag_valid,
          enable: enable,
          thresh: thresh,
          num_taps: num_taps
      };
      for (int k = 1; k < DECIDE_STAGE; k++) meta_pipe[k] <= meta_pipe[k-1];
    end
  end

  always_comb begin
    busy = enable;
    for (int k = 0; k < DECIDE_STAGE; k++) busy = busy | meta_pipe[k].enable;
  end

  // The evaluation registers load only while an enabled bank is in flight
  logic eval_en;
  logic eval_clk;

  assign eval_en = step && busy;

  dl_clkgate u_eval_gate (
      .clk    (clk),
      .en     (eval_en),
      .test_en(1'b0),
      .gclk   (eval_clk)
  );

  // ===========================================================================
  // Zero-frequency response of each filter
  // ===========================================================================
  logic [MAX_TAPS-1:0] sum_window;

  always_comb begin
    for (int m = 0; m < MAX_TAPS; m++) begin
      sum_window[m] = (m + int'(meta_pipe[0].num_taps) / 2 >= CENTRE)
          && (m < CENTRE + int'(meta_pipe[0].num_taps) / 2);
    end
  end

  logic signed [1:0][1:0][SUM_W-1:0] resp_re;
  logic signed [1:0][1:0][SUM_W-1:0] resp_im;

  for (genvar i = 0; i < 2; i++) begin : g_out
    for (genvar j = 0; j < 2; j++) begin : g_in
      logic signed [MAX_TAPS-1:0][TAP_W-1:0] re_terms;
      logic signed [MAX_TAPS-1:0][TAP_W-1:0] im_terms;
      logic signed [   SUM_W-1:0]            re_sum;
      logic signed [   SUM_W-1:0]            im_sum;
      logic signed [   SUM_W-1:0]            re_pad   [SUM_PAD+1];
      logic signed [   SUM_W-1:0]            im_pad   [SUM_PAD+1];

      for (genvar m = 0; m < MAX_TAPS; m++) begin : g_tap
        assign re_terms[m] = sum_window[m] ? held_taps[i][j][m].re : '0;
        assign im_terms[m] = sum_window[m] ? held_taps[i][j][m].im : '0;
      end

      dl_mimo_tree #(
          .NUM  (MAX_TAPS),
          .IN_W (TAP_W),
          .OUT_W(SUM_W)
      ) u_re (
          .clk  (eval_clk),
          .step (eval_en),
          .terms(re_terms),
          .sum  (re_sum)
      );

      dl_mimo_tree #(
          .NUM  (MAX_TAPS),
          .IN_W (TAP_W),
          .OUT_W(SUM_W)
      ) u_im (
          .clk  (eval_clk),
          .step (eval_en),
          .terms(im_terms),
          .sum  (im_sum)
      );

      assign re_pad[0] = re_sum;
      assign im_pad[0] = im_sum;

      for (genvar k = 1; k <= SUM_PAD; k++) begin : g_pad
        always_ff @(posedge eval_clk) begin
          if (eval_en || CLOCK_GATING) begin
            re_pad[k] <= re_pad[k-1];
            im_pad[k] <= im_pad[k-1];
          end
        end
      end

      assign resp_re[i][j] = re_pad[SUM_PAD];
      assign resp_im[i][j] = im_pad[SUM_PAD];
    end
  end

  // ===========================================================================
  // Determinant and power products
  // ===========================================================================
  // Products of the diagonal (main) and the cross (anti) pairs
  logic signed [PROD_W-1:0] main_rr;
  logic signed [PROD_W-1:0] main_ii;
  logic signed [PROD_W-1:0] main_ri;
  logic signed [PROD_W-1:0] main_ir;
  logic signed [PROD_W-1:0] anti_rr;
  logic signed [PROD_W-1:0] anti_ii;
  logic signed [PROD_W-1:0] anti_ri;
  logic signed [PROD_W-1:0] anti_ir;
  logic [7:0][SQUARE_W-1:0] square;

  function automatic logic [SQUARE_W-1:0] square_of(input logic signed [SUM_W-1:0] value);
    logic signed [PROD_W-1:0] product;
    product = value * value;
    return product;
  endfunction

  always_ff @(posedge eval_clk) begin
    if (eval_en || CLOCK_GATING) begin
      main_rr <= $signed(resp_re[0][0]) * $signed(resp_re[1][1]);
      main_ii <= $signed(resp_im[0][0]) * $signed(resp_im[1][1]);
      main_ri <= $signed(resp_re[0][0]) * $signed(resp_im[1][1]);
      main_ir <= $signed(resp_im[0][0]) * $signed(resp_re[1][1]);
      anti_rr <= $signed(resp_re[0][1]) * $signed(resp_re[1][0]);
      anti_ii <= $signed(resp_im[0][1]) * $signed(resp_im[1][0]);
      anti_ri <= $signed(resp_re[0][1]) * $signed(resp_im[1][0]);
      anti_ir <= $signed(resp_im[0][1]) * $signed(resp_re[1][0]);
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          square[4*i+2*j]   <= square_of(resp_re[i][j]);
          square[4*i+2*j+1] <= square_of(resp_im[i][j]);
        end
      end
    end
  end

  // ===========================================================================
  // Determinant magnitude against the power
  // ===========================================================================
  logic signed [  DET_W-1:0] det_re;
  logic signed [  DET_W-1:0] det_im;
  logic        [POWER_W-1:0] power_low;
  logic        [POWER_W-1:0] power_high;
  logic        [  MAG_W-1:0] magnitude;
  logic        [POWER_W-1:0] power;
  logic        [  CMP_W-1:0] scaled_det;
  logic        [  CMP_W-1:0] scaled_power;

  function automatic logic [MAG_W-1:0] abs_of(input logic signed [DET_W-1:0] value);
    return value[DET_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  always_ff @(posedge eval_clk) begin
    if (eval_en || CLOCK_GATING) begin
      det_re <= DET_W'(main_rr) - DET_W'(main_ii) - DET_W'(anti_rr) + DET_W'(anti_ii);
      det_im <= DET_W'(main_ri) + DET_W'(main_ir) - DET_W'(anti_ri) - DET_W'(anti_ir);
      power_low <= POWER_W'(square[0]) + POWER_W'(square[1]) + POWER_W'(square[2])
          + POWER_W'(square[3]);
      power_high <= POWER_W'(square[4]) + POWER_W'(square[5]) + POWER_W'(square[6])
          + POWER_W'(square[7]);

      magnitude <= abs_of(det_re) + abs_of(det_im);
      power <= power_low + power_high;

      scaled_det <= CMP_W'({magnitude, 8'b0});
      scaled_power <= CMP_W'(power) * CMP_W'(meta_pipe[6].thresh);
    end
  end

  // ===========================================================================
  // Main tap of the X row, on-time taps only
  // ===========================================================================
  cand_t level[LEVELS+1][SLOTS];

  always_ff @(posedge eval_clk) begin
    if (eval_en || CLOCK_GATING) begin
      for (int k = 0; k < SLOTS; k++) begin
        level[0][k] <= '0;
        if (k < CANDIDATES) begin
          int m;
          m = 2 * k;
          level[0][k].valid <= (m + int'(meta_pipe[1].num_taps) / 2 >= CENTRE)
              && (m < CENTRE + int'(meta_pipe[1].num_taps) / 2);
          level[0][k].energy <= EX_W'(x_energy[0][m]) + EX_W'(x_energy[1][m]);
          level[0][k].index <= TAP_IDX_W'(m);
        end
      end

      // A later candidate wins only with strictly more energy
      for (int l = 0; l < LEVELS; l++) begin
        for (int k = 0; k < SLOTS >> (l + 1); k++) begin
          cand_t left;
          cand_t right;
          left  = level[l][2*k];
          right = level[l][2*k+1];
          if (right.valid && (!left.valid || right.energy > left.energy)) level[l+1][k] <= right;
          else level[l+1][k] <= left;
        end
      end
    end
  end

  logic [TAP_IDX_W-1:0] ref_pipe[REF_PAD+1];

  assign ref_pipe[0] = level[LEVELS][0].index;

  for (genvar k = 1; k <= REF_PAD; k++) begin : g_ref_pad
    always_ff @(posedge eval_clk) begin
      if (eval_en || CLOCK_GATING) ref_pipe[k] <= ref_pipe[k-1];
    end
  end

  // ===========================================================================
  // Persistence, hold and decision
  // ===========================================================================
  // The decision stage needs no settings of its own
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t       meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        low;
  logic        held;
  logic        counted;
  logic  [2:0] count;
  logic  [2:0] count_next;
  logic        hold;
  seq_t        hold_until;
  logic        fire;

  assign meta       = meta_pipe[DECIDE_STAGE-1];
  assign low        = scaled_det < scaled_power;
  assign held       = hold && !seq_ge(meta.tag, hold_until);
  assign counted    = meta.valid && meta.enable && !held && low;
  assign count_next = counted ? count + 3'd1 : 3'd0;
  assign fire       = step && counted && (count_next >= 3'(PERSIST));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count      <= '0;
      hold       <= 1'b0;
      hold_until <= '0;
      due        <= 1'b0;
      ref_tap    <= '0;
    end else if (step) begin
      count <= fire ? 3'd0 : count_next;
      due   <= fire;
      if (fire) begin
        hold       <= 1'b1;
        hold_until <= meta.tag + seq_t'(REBUILD_LEAD + UPD_DELAY);
        ref_tap    <= ref_pipe[REF_PAD];
      end else if (!held) begin
        hold <= 1'b0;
      end
    end
  end

  assign issue        = fire;
  assign issue_target = meta.tag + seq_t'(REBUILD_LEAD);

  // ===========================================================================
  // Mirror of the X row about the reference tap
  // ===========================================================================
  localparam logic signed [TAP_W-1:0] TAP_MAX = {1'b0, {(TAP_W - 1) {1'b1}}};
  localparam logic signed [TAP_W-1:0] TAP_MIN = {1'b1, {(TAP_W - 1) {1'b0}}};

  function automatic logic signed [TAP_W-1:0] negate(input logic signed [TAP_W-1:0] value);
    return (value == TAP_MIN) ? TAP_MAX : -value;
  endfunction

  always_comb begin
    y_mirror = '0;
    for (int m = 0; m < MAX_TAPS; m++) begin
      int k;
      k = 2 * int'(ref_tap) - m;
      if (window[m] && k >= 0 && k < MAX_TAPS) begin
        if (window[k]) begin
          y_mirror[1][m].re = x_taps[0][k].re;
          y_mirror[1][m].im = negate(x_taps[0][k].im);
          y_mirror[0][m].re = negate(x_taps[1][k].re);
          y_mirror[0][m].im = x_taps[1][k].im;
        end
      end
    end
  end

endmodule
