// =============================================================================
// dl_foe_det.sv : fourth-power frequency detector and PI loop
// =============================================================================

module dl_foe_det
  import dl_pkg::*;
#(
    localparam int FREQ_FRAC = 16,
    localparam int LOOP_W    = PHASE_W + FREQ_FRAC,
    localparam int FREQ_MAX  = 4095
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      step,
    input  sym_blk_t                  sym_in,
    input  logic                      live_in,
    input  logic                      freeze_in,
    input  logic                      qam_in,
    input  logic        [        4:0] kp_shift_in,
    input  logic        [        4:0] ki_shift_in,
    input  logic        [        2:0] lock_len_in,
    input  logic        [        2:0] lock_th_in,
    input  logic                      run,
    input  logic                      da_load,
    input  logic                      da_update,
    input  phase_t                    da_angle,
    input  logic        [        4:0] da_kp_shift,
    input  logic        [        4:0] da_ki_shift,
    input  logic        [        2:0] da_lock_len,
    input  logic        [        2:0] da_lock_th,
    input  logic                      loaded,
    output logic                      load_made,
    output logic                      pilot_made,
    output logic                      settled,
    output logic signed [PHASE_W-1:0] freq,
    output logic                      clamp
);

  localparam int PAIRS = 2 * SYMBOLS;
  localparam int MUL_W = 2 * SYM_W;
  localparam int DIFF_W = MUL_W + 1;
  localparam int LEN_W = $clog2(DIFF_W + 1);
  localparam int NORM_B = 12;
  localparam int NORM_W = NORM_B + 1;
  localparam int SQ_SH = 12;
  localparam int SQ1_W = 13;
  localparam int SQ2_W = 13;
  localparam int SUM_W = 23;
  localparam int AVG_SHIFT = 4;
  localparam int AVG_W = SUM_W + AVG_SHIFT;
  localparam int LAG = 2;
  localparam int ANGLE_SHIFT = 3;
  localparam int E_W = PHASE_W - ANGLE_SHIFT;
  localparam int CORDIC_DEPTH = 9;
  localparam int SUM_STAGE = 11;
  localparam int CTRL_DEPTH = SUM_STAGE + 1 + CORDIC_DEPTH;
  localparam int SHIFT_W = 5;
  localparam int CTRL_W = 18;
  localparam int LOCK_COUNT_W = 12;
  localparam int LOCK_BASE = 5;
  localparam int GEAR_MAX = (1 << SHIFT_W) - 1;
  localparam int GEAR_MIN = 6;
  localparam int COUNT_W = GEAR_MAX;
  localparam logic signed [LOOP_W+1:0] LIMIT = (LOOP_W + 2)'(FREQ_MAX * (1 << FREQ_FRAC));

  typedef struct packed {
    logic signed [MUL_W-1:0] rr;
    logic signed [MUL_W-1:0] ii;
    logic signed [MUL_W-1:0] ir;
    logic signed [MUL_W-1:0] ri;
  } prod_t;

  // ===========================================================================
  // Control carried with the block
  // ===========================================================================
  logic [CTRL_DEPTH-1:0] live_q;
  logic [    CTRL_W-1:0] ctrl_in;
  logic [    CTRL_W-1:0] ctrl_out;
  logic                  freeze_d;
  logic                  qam_d;
  logic [           4:0] kp_shift_d;
  logic [           4:0] ki_shift_d;
  logic [           2:0] lock_len_d;
  logic [           2:0] lock_th_d;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= '0;
    else if (step) live_q <= {live_q[CTRL_DEPTH-2:0], live_in};
  end

  assign ctrl_in = {qam_in, freeze_in, kp_shift_in, ki_shift_in, lock_len_in, lock_th_in};

  dl_step_delay #(
      .WIDTH(CTRL_W),
      .DEPTH(CTRL_DEPTH),
      .CLEAR(1'b1)
  ) u_ctrl_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (ctrl_in),
      .dout (ctrl_out)
  );

  assign {qam_d, freeze_d, kp_shift_d, ki_shift_d, lock_len_d, lock_th_d} = ctrl_out;

  // ===========================================================================
  // Differential products
  // ===========================================================================
  // Symbols two apart turn by twice the offset for the same noise, which
  // halves the spread of the estimate. The detector range drops to 1/16 turn
  // per symbol, still above the 0.054 that 500 MHz is at the slowest rate.
  sym_t [1:0][LAG-1:0] prev_q;
  prod_t [1:0][SYMBOLS-1:0] prod_q;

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
      for (int p = 0; p < 2; p++) begin
        for (int k = 0; k < LAG; k++) prev_q[p][k] <= sym_in[p][SYMBOLS-LAG+k];
        for (int n = 0; n < SYMBOLS; n++) begin
          sym_t now_sym;
          sym_t old_sym;
          now_sym = sym_in[p][n];
          old_sym = (n < LAG) ? prev_q[p][n] : sym_in[p][n-LAG];
          prod_q[p][n].rr <= now_sym.re * old_sym.re;
          prod_q[p][n].ii <= now_sym.im * old_sym.im;
          prod_q[p][n].ir <= now_sym.im * old_sym.re;
          prod_q[p][n].ri <= now_sym.re * old_sym.im;
        end
      end
    end
  end

  logic signed [DIFF_W-1:0] diff_re_q[PAIRS];
  logic signed [DIFF_W-1:0] diff_im_q[PAIRS];

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          diff_re_q[p*SYMBOLS+n] <= DIFF_W'(prod_q[p][n].rr) + DIFF_W'(prod_q[p][n].ii);
          diff_im_q[p*SYMBOLS+n] <= DIFF_W'(prod_q[p][n].ir) - DIFF_W'(prod_q[p][n].ri);
        end
      end
    end
  end

  // ===========================================================================
  // Magnitude normalization
  // ===========================================================================
  logic signed [DIFF_W-1:0] held_re_q[PAIRS];
  logic signed [DIFF_W-1:0] held_im_q[PAIRS];
  logic        [ LEN_W-1:0] length_q [PAIRS];
  logic signed [NORM_W-1:0] norm_re_q[PAIRS];
  logic signed [NORM_W-1:0] norm_im_q[PAIRS];

  function automatic logic [LEN_W-1:0] bit_length(input logic signed [DIFF_W-1:0] re,
                                                  input logic signed [DIFF_W-1:0] im);
    logic [DIFF_W-1:0] magnitude;
    logic [ LEN_W-1:0] length;
    magnitude = (re ^ {DIFF_W{re[DIFF_W-1]}}) | (im ^ {DIFF_W{im[DIFF_W-1]}});
    length = '0;
    for (int i = 0; i < DIFF_W; i++) begin
      if (magnitude[i]) length = LEN_W'(i + 1);
    end
    return length;
  endfunction

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int i = 0; i < PAIRS; i++) begin
        held_re_q[i] <= diff_re_q[i];
        held_im_q[i] <= diff_im_q[i];
        length_q[i]  <= bit_length(diff_re_q[i], diff_im_q[i]);
      end
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int i = 0; i < PAIRS; i++) begin
        if (length_q[i] > LEN_W'(NORM_B)) begin
          norm_re_q[i] <= NORM_W'(held_re_q[i] >>> (length_q[i] - LEN_W'(NORM_B)));
          norm_im_q[i] <= NORM_W'(held_im_q[i] >>> (length_q[i] - LEN_W'(NORM_B)));
        end else begin
          norm_re_q[i] <= NORM_W'(held_re_q[i] <<< (LEN_W'(NORM_B) - length_q[i]));
          norm_im_q[i] <= NORM_W'(held_im_q[i] <<< (LEN_W'(NORM_B) - length_q[i]));
        end
      end
    end
  end

  // ===========================================================================
  // Fourth power by two complex squares
  // ===========================================================================
  // Each square takes two multiplies, the real part as (a + b)(a - b).
  // Products with |dn|^2 = (a + b)^2 - 2ab at or above 2^24 are halved (shift
  // 14). The bit length alone weights the fourth power by the angle of d,
  // which biases the block sum at low SNR.
  //
  // The second square drops 0 to 3 more bits by where |dn|^2 falls within its
  // octave, in half-octave steps, so every fourth power is 2^10 to 2^11 in
  // magnitude. Left at 1 to 16 with |d|, the weight adds noise to the angle.
  localparam int HALVE_LIMIT = 1 << (2 * NORM_B);
  localparam int FINE_STEPS = 3;
  localparam int FINE_W = 2;
  localparam int Z_SH = SQ_SH - 2;
  // 2^22.5, 2^23 and 2^23.5, rounded
  localparam int FINE_LIMIT[FINE_STEPS] = '{5931642, 8388608, 11863283};
  localparam int P1_W = 2 * NORM_W + 2;
  localparam int P2_W = 2 * SQ1_W + 2;

  logic signed [  P1_W-1:0] sq1_dd_q  [PAIRS];
  logic signed [  P1_W-1:0] sq1_ri_q  [PAIRS];
  logic signed [  P1_W-1:0] sq1_pp_q  [PAIRS];
  logic signed [ SQ1_W-1:0] sq1_re_q  [PAIRS];
  logic signed [ SQ1_W-1:0] sq1_im_q  [PAIRS];
  logic signed [   SQ1_W:0] sq1_sum_q [PAIRS];
  logic signed [   SQ1_W:0] sq1_diff_q[PAIRS];
  logic signed [  P2_W-1:0] sq2_dd_q  [PAIRS];
  logic signed [  P2_W-1:0] sq2_ri_q  [PAIRS];
  logic        [FINE_W-1:0] fine_q    [PAIRS];
  logic        [FINE_W-1:0] fine2_q   [PAIRS];
  logic signed [ SQ2_W-1:0] pow_re_q  [PAIRS];
  logic signed [ SQ2_W-1:0] pow_im_q  [PAIRS];

  function automatic logic signed [P2_W+1:0] round_shift_by(input logic signed [P2_W+1:0] value,
                                                            input int shift);
    return (value + (P2_W + 2)'(1 << (shift - 1))) >>> shift;
  endfunction

  function automatic logic signed [P2_W+1:0] round_shift(input logic signed [P2_W+1:0] value);
    return round_shift_by(value, SQ_SH);
  endfunction

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int i = 0; i < PAIRS; i++) begin
        logic signed [NORM_W:0] plus;
        logic signed [NORM_W:0] minus;
        plus  = (NORM_W + 1)'(norm_re_q[i]) + (NORM_W + 1)'(norm_im_q[i]);
        minus = (NORM_W + 1)'(norm_re_q[i]) - (NORM_W + 1)'(norm_im_q[i]);
        sq1_dd_q[i] <= plus * minus;
        sq1_ri_q[i] <= P1_W'(norm_re_q[i] * norm_im_q[i]);
        sq1_pp_q[i] <= plus * plus;
      end
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int i = 0; i < PAIRS; i++) begin
        logic signed [ SQ1_W-1:0] re_round;
        logic signed [ SQ1_W-1:0] im_round;
        logic signed [    P1_W:0] magnitude;
        logic                     halve;
        logic        [FINE_W-1:0] fine;
        magnitude = (P1_W + 1)'(sq1_pp_q[i]) - ((P1_W + 1)'(sq1_ri_q[i]) <<< 1);
        halve = magnitude >= (P1_W + 1)'(HALVE_LIMIT);
        fine = '0;
        for (int k = 0; k < FINE_STEPS; k++) begin
          if (magnitude >= ((P1_W + 1)'(FINE_LIMIT[k]) <<< (halve ? 2 : 0)))
            fine = fine + FINE_W'(1);
        end
        fine_q[i] <= fine;
        if (halve) begin
          re_round = SQ1_W'(round_shift_by((P2_W + 2)'(sq1_dd_q[i]), SQ_SH + 2));
          im_round = SQ1_W'(round_shift_by((P2_W + 2)'(sq1_ri_q[i]) <<< 1, SQ_SH + 2));
        end else begin
          re_round = SQ1_W'(round_shift((P2_W + 2)'(sq1_dd_q[i])));
          im_round = SQ1_W'(round_shift((P2_W + 2)'(sq1_ri_q[i]) <<< 1));
        end
        sq1_re_q[i]   <= re_round;
        sq1_im_q[i]   <= im_round;
        sq1_sum_q[i]  <= (SQ1_W + 1)'(re_round) + (SQ1_W + 1)'(im_round);
        sq1_diff_q[i] <= (SQ1_W + 1)'(re_round) - (SQ1_W + 1)'(im_round);
      end
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int i = 0; i < PAIRS; i++) begin
        sq2_dd_q[i] <= sq1_sum_q[i] * sq1_diff_q[i];
        sq2_ri_q[i] <= P2_W'(sq1_re_q[i] * sq1_im_q[i]);
        fine2_q[i]  <= fine_q[i];
      end
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int i = 0; i < PAIRS; i++) begin
        pow_re_q[i] <= SQ2_W'(round_shift_by((P2_W + 2)'(sq2_dd_q[i]), Z_SH + int'(fine2_q[i])));
        pow_im_q[i] <= SQ2_W'(round_shift_by(
            (P2_W + 2)'(sq2_ri_q[i]) <<< 1, Z_SH + int'(fine2_q[i])
        ));
      end
    end
  end

  // ===========================================================================
  // Block sum in three stages of four-input adds
  // ===========================================================================
  localparam int GROUP = 4;
  localparam int N1 = (PAIRS + GROUP - 1) / GROUP;
  localparam int N2 = (N1 + GROUP - 1) / GROUP;

  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic sum_t add4(input sum_t a, input sum_t b, input sum_t c, input sum_t d);
    return (a + b) + (c + d);
  endfunction

  sum_t pow_re_wide[N1*GROUP];
  sum_t pow_im_wide[N1*GROUP];
  sum_t tree1_re_q[N2*GROUP];
  sum_t tree1_im_q[N2*GROUP];
  sum_t tree2_re_q[GROUP];
  sum_t tree2_im_q[GROUP];
  sum_t total_re_q;
  sum_t total_im_q;

  always_comb begin
    for (int i = 0; i < N1 * GROUP; i++) begin
      pow_re_wide[i] = (i < PAIRS) ? SUM_W'(pow_re_q[i]) : '0;
      pow_im_wide[i] = (i < PAIRS) ? SUM_W'(pow_im_q[i]) : '0;
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int g = 0; g < N2 * GROUP; g++) begin
        if (g < N1) begin
          tree1_re_q[g] <= add4(
              pow_re_wide[4*g], pow_re_wide[4*g+1], pow_re_wide[4*g+2], pow_re_wide[4*g+3]
          );
          tree1_im_q[g] <= add4(
              pow_im_wide[4*g], pow_im_wide[4*g+1], pow_im_wide[4*g+2], pow_im_wide[4*g+3]
          );
        end else begin
          tree1_re_q[g] <= '0;
          tree1_im_q[g] <= '0;
        end
      end
      for (int g = 0; g < GROUP; g++) begin
        if (g < N2) begin
          tree2_re_q[g] <= add4(
              tree1_re_q[4*g], tree1_re_q[4*g+1], tree1_re_q[4*g+2], tree1_re_q[4*g+3]
          );
          tree2_im_q[g] <= add4(
              tree1_im_q[4*g], tree1_im_q[4*g+1], tree1_im_q[4*g+2], tree1_im_q[4*g+3]
          );
        end else begin
          tree2_re_q[g] <= '0;
          tree2_im_q[g] <= '0;
        end
      end
      total_re_q <= add4(tree2_re_q[0], tree2_re_q[1], tree2_re_q[2], tree2_re_q[3]);
      total_im_q <= add4(tree2_im_q[0], tree2_im_q[1], tree2_im_q[2], tree2_im_q[3]);
    end
  end

  // ===========================================================================
  // Vector average of the block sums
  // ===========================================================================
  // The angle of a single block sum is heavy-tailed at low SNR, so the sums
  // are averaged as vectors before the angle is taken. Void blocks leave the
  // average alone.
  typedef logic signed [AVG_W-1:0] avg_t;

  avg_t avg_re_q;
  avg_t avg_im_q;
  logic live_sum;

  assign live_sum = live_q[SUM_STAGE-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      avg_re_q <= '0;
      avg_im_q <= '0;
    end else if (step && live_sum) begin
      avg_re_q <= avg_re_q - (avg_re_q >>> AVG_SHIFT) + AVG_W'(total_re_q);
      avg_im_q <= avg_im_q - (avg_im_q >>> AVG_SHIFT) + AVG_W'(total_im_q);
    end
  end

  // ===========================================================================
  // Angle of the average
  // ===========================================================================
  phase_t angle;

  dl_cordic_vec #(
      .VEC_W(AVG_W)
  ) u_cordic (
      .clk  (clk),
      .step (step),
      .x_in (avg_re_q),
      .y_in (avg_im_q),
      .angle(angle)
  );

  // ===========================================================================
  // Error against the loop frequency
  // ===========================================================================
  phase_t                   residual;
  logic signed [   E_W-1:0] error;
  logic signed [LOOP_W-1:0] error_wide;
  logic signed [LOOP_W-1:0] integ_step;
  logic signed [  LOOP_W:0] word_step_q;
  logic signed [LOOP_W-1:0] integ_step_q;
  logic signed [   E_W-1:0] error_q;
  logic signed [LOOP_W-1:0] da_wide;
  logic                     update_q;
  logic                     da_q;
  logic                     coarse_q;
  logic        [       2:0] lock_len_q;
  logic        [       2:0] lock_th_q;

  assign residual   = angle - phase_t'(freq <<< ANGLE_SHIFT);
  assign error      = E_W'($signed(residual) >>> ANGLE_SHIFT);
  assign error_wide = LOOP_W'(error) <<< FREQ_FRAC;
  assign da_wide    = LOOP_W'($signed(da_angle)) <<< FREQ_FRAC;

  // 16QAM and 64QAM blocks leave the detector update to the data-aided path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_q   <= 1'b0;
      da_q       <= 1'b0;
      coarse_q   <= 1'b0;
      lock_len_q <= '0;
      lock_th_q  <= '0;
    end else if (step) begin
      update_q   <= (live_q[CTRL_DEPTH-1] && !freeze_d && !qam_d) || da_load || da_update;
      da_q       <= da_load || da_update;
      coarse_q   <= da_load;
      lock_len_q <= da_update ? da_lock_len : lock_len_d;
      lock_th_q  <= da_update ? da_lock_th : lock_th_d;
    end
  end

  // ===========================================================================
  // Integrator gear
  // ===========================================================================
  // The integral shift is one less than the bit length of the update count,
  // from 6 up to ki, so the integrator gain stays between one and two times
  // that of a running mean. A fixed ki would take several times 2^ki blocks
  // to acquire, and a shift of the full bit length leaves an offset that
  // decays only with the square root of the count.
  logic [SHIFT_W-1:0] gear_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] mask_q;
  logic               gear_up;
  logic [SHIFT_W-1:0] gear_now;
  logic [SHIFT_W-1:0] gear_hold;
  logic [SHIFT_W-1:0] gear_raise;
  logic [SHIFT_W-1:0] shift_hold;
  logic [SHIFT_W-1:0] shift_up;
  logic               loop_load;
  logic               detector_load;

  // The coarse estimate loads once, and only the detector counts updates.
  assign loop_load = step && update_q && run && !(coarse_q && loaded);
  assign detector_load = loop_load && !da_q;
  assign load_made = loop_load && coarse_q;
  assign pilot_made = loop_load && da_q && !coarse_q;
  assign gear_up = detector_load && (gear_q != SHIFT_W'(GEAR_MAX)) && (count_q == mask_q);

  // An update in this step may raise the gear for the error formed now, and
  // a step without run clears the gear before the next update is made.
  assign gear_now = run ? gear_q : '0;
  assign gear_hold = (gear_now <= SHIFT_W'(GEAR_MIN)) ? SHIFT_W'(GEAR_MIN) : gear_now - SHIFT_W'(1);
  assign gear_raise = (gear_now < SHIFT_W'(GEAR_MIN)) ? SHIFT_W'(GEAR_MIN) : gear_now;
  assign shift_hold = (gear_hold < ki_shift_d) ? gear_hold : ki_shift_d;
  assign shift_up = (gear_raise < ki_shift_d) ? gear_raise : ki_shift_d;

  always_ff @(posedge clk) begin
    if (!rst_n || (step && !run)) begin
      gear_q  <= '0;
      count_q <= '0;
      mask_q  <= '0;
    end else if (detector_load && (gear_q != SHIFT_W'(GEAR_MAX))) begin
      count_q <= count_q + COUNT_W'(1);
      if (gear_up) begin
        gear_q <= gear_q + SHIFT_W'(1);
        mask_q <= {mask_q[COUNT_W-2:0], 1'b1};
      end
    end
  end

  assign integ_step = gear_up ? (error_wide >>> shift_up) : (error_wide >>> shift_hold);

  // The sum of both terms is registered so the loop update is one add. A
  // coarse estimate waits in the integrator step.
  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      if (da_load) begin
        integ_step_q <= da_wide;
        word_step_q  <= '0;
        error_q      <= '0;
      end else if (da_update) begin
        integ_step_q <= da_wide >>> da_ki_shift;
        word_step_q <= (LOOP_W + 1)'(da_wide >>> da_ki_shift) +
            (LOOP_W + 1)'(da_wide >>> da_kp_shift);
        error_q <= '0;
      end else begin
        integ_step_q <= integ_step;
        word_step_q  <= (LOOP_W + 1)'(integ_step) + (LOOP_W + 1)'(error_wide >>> kp_shift_d);
        error_q      <= error;
      end
    end
  end

  // ===========================================================================
  // Loop state
  // ===========================================================================
  logic signed [LOOP_W-1:0] integ_q;
  logic signed [LOOP_W-1:0] word_q;
  logic signed [LOOP_W+1:0] integ_sum;
  logic signed [LOOP_W+1:0] word_sum;
  logic signed [LOOP_W+1:0] coarse_sum;
  logic                     integ_over;
  logic                     word_over;
  logic                     coarse_over;

  assign integ_sum = (LOOP_W + 2)'(integ_q) + (LOOP_W + 2)'(integ_step_q);
  assign word_sum = (LOOP_W + 2)'(integ_q) + (LOOP_W + 2)'(word_step_q);
  assign integ_over = (integ_sum > LIMIT) || (integ_sum < -LIMIT);
  assign word_over = (word_sum > LIMIT) || (word_sum < -LIMIT);

  assign coarse_sum = (LOOP_W + 2)'(word_q) + (LOOP_W + 2)'(integ_step_q);
  assign coarse_over = (coarse_sum > LIMIT) || (coarse_sum < -LIMIT);

  function automatic logic signed [LOOP_W-1:0] clip(input logic signed [LOOP_W+1:0] value);
    if (value > LIMIT) return LOOP_W'(LIMIT);
    if (value < -LIMIT) return LOOP_W'(-LIMIT);
    return LOOP_W'(value);
  endfunction

  // A step without foe_run clears the loop, so every acquisition starts afresh
  always_ff @(posedge clk) begin
    if (!rst_n || (step && !run)) begin
      integ_q <= '0;
      word_q  <= '0;
      clamp   <= 1'b0;
    end else if (loop_load && coarse_q) begin
      integ_q <= clip(coarse_sum);
      word_q  <= clip(coarse_sum);
      clamp   <= coarse_over;
    end else if (loop_load) begin
      integ_q <= clip(integ_sum);
      word_q  <= clip(word_sum);
      clamp   <= integ_over || word_over;
    end
  end

  assign freq = PHASE_W'(word_q >>> FREQ_FRAC);

  // ===========================================================================
  // Frequency-lock windows and settled tag
  // ===========================================================================
  // Each window sums F and the detector error over C updates. It passes when
  // its mean F is within B of the mean of the window before and its mean
  // error within 2B, and the second pass in a row sets the tag.
  localparam int FSUM_W = PHASE_W + LOCK_COUNT_W - 3;
  localparam int ESUM_W = E_W + LOCK_COUNT_W + 1;
  localparam int MEAN_W = PHASE_W - 3;
  localparam int EBOUND_SHIFT = LOCK_BASE + 1;

  logic        [LOCK_COUNT_W-1:0] lock_count_q;
  logic signed [      FSUM_W-1:0] freq_sum_q;
  logic signed [      ESUM_W-1:0] error_sum_q;
  logic signed [      MEAN_W-1:0] mean_prev_q;
  logic                           mean_valid_q;
  logic                           pass_prev_q;
  logic                           lock_update;
  logic        [LOCK_COUNT_W-1:0] lock_end;
  logic                           lock_last;
  logic signed [      FSUM_W-1:0] freq_sum;
  logic signed [      ESUM_W-1:0] error_sum;
  logic signed [      MEAN_W-1:0] mean;
  logic signed [        MEAN_W:0] mean_drift;
  logic signed [        MEAN_W:0] mean_bound;
  logic signed [      ESUM_W-1:0] error_bound;
  logic                           mean_ok;
  logic                           error_ok;
  logic                           lock_pass;

  assign lock_update = loop_load && !coarse_q;
  assign lock_end = (LOCK_COUNT_W'(1) << (4'(lock_len_q) + 4'(LOCK_BASE))) - LOCK_COUNT_W'(1);
  assign lock_last = (lock_count_q >= lock_end);

  // |F| <= 4095 and |e| <= 4096 keep both sums exact up to 2^12 updates
  assign freq_sum = freq_sum_q + FSUM_W'(freq);
  assign error_sum = error_sum_q + ESUM_W'(error_q);
  assign mean = MEAN_W'(freq_sum >>> (4'(lock_len_q) + 4'(LOCK_BASE)));
  assign mean_drift = (MEAN_W + 1)'(mean) - (MEAN_W + 1)'(mean_prev_q);
  assign mean_bound = (MEAN_W + 1)'(1) << lock_th_q;
  assign error_bound = ESUM_W'(1) << (5'(lock_th_q) + 5'(lock_len_q) + 5'(EBOUND_SHIFT));
  assign mean_ok = mean_valid_q && (mean_drift <= mean_bound) && (mean_drift >= -mean_bound);
  assign error_ok = (error_sum <= error_bound) && (error_sum >= -error_bound);
  assign lock_pass = lock_update && lock_last && mean_ok && error_ok;

  // A load restarts the test, because the frequency before it says nothing
  always_ff @(posedge clk) begin
    if (!rst_n || (step && !run) || load_made) begin
      lock_count_q <= '0;
      freq_sum_q   <= '0;
      error_sum_q  <= '0;
      mean_prev_q  <= '0;
      mean_valid_q <= 1'b0;
      pass_prev_q  <= 1'b0;
    end else if (lock_update) begin
      if (lock_last) begin
        lock_count_q <= '0;
        freq_sum_q   <= '0;
        error_sum_q  <= '0;
        mean_prev_q  <= mean;
        mean_valid_q <= 1'b1;
        pass_prev_q  <= lock_pass;
      end else begin
        lock_count_q <= lock_count_q + LOCK_COUNT_W'(1);
        freq_sum_q   <= freq_sum;
        error_sum_q  <= error_sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (step && !run)) settled <= 1'b0;
    else if (lock_pass && pass_prev_q) settled <= 1'b1;
  end

endmodule
