// =============================================================================
// dl_foe_da.sv : data-aided frequency detector for 16QAM and 64QAM
// =============================================================================

module dl_foe_da
  import dl_pkg::*;
#(
    localparam int MUL_W    = 2 * SYM_W,
    localparam int PROD_W   = MUL_W + 1,
    localparam int COARSE_W = 32,
    localparam int HEAD_W   = 40,
    localparam int PILOT_W  = 17,
    localparam int PERR_W   = 19
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   step,
    input  sym_blk_t                               sym_in,
    input  ksb_blk_t                               ksb_in,
    input  logic        [        1:0][SYMBOLS-1:0] first_in,
    input  logic        [        1:0][SYMBOLS-1:0] last_in,
    input  hdr_weight_t [        1:0][SYMBOLS-1:0] weight_in,
    input  logic                                   live_in,
    input  logic                                   taken_in,
    input  logic                                   stamp_in,
    input  logic                                   qam_in,
    input  logic                                   freeze_in,
    input  logic        [        4:0]              kp_shift_in,
    input  logic        [        4:0]              ki_shift_in,
    input  logic        [        2:0]              hdr_avg_in,
    input  logic        [        2:0]              lock_len_in,
    input  logic        [        2:0]              lock_th_in,
    input  logic                                   load_made,
    input  logic                                   pilot_made,
    output logic                                   load,
    output logic                                   update,
    output phase_t                                 angle,
    output logic        [        4:0]              kp_shift,
    output logic        [        4:0]              ki_shift,
    output logic        [        2:0]              lock_len,
    output logic        [        2:0]              lock_th,
    output logic                                   loaded,
    output logic        [PHASE_W-1:0]              perr
);

  localparam int PAIRS = 2 * SYMBOLS;
  localparam int PV_W = SYM_W + 2;
  localparam int Z_W = PROD_W + HDR_WEIGHT_W;
  localparam int VEC_SHIFT = 8;
  localparam int TREE_DEPTH = 3;
  localparam int CORDIC_DEPTH = 9;
  localparam int CTRL_W = 23;
  localparam int REQ_W = 18;
  localparam int PERR_SHIFT = 3;
  localparam int HDR_COUNT_W = 4;
  localparam logic [PERR_W-1:0] PERR_START = '1;

  typedef enum logic [1:0] {
    COLLECT_IDLE = 2'd0,
    COLLECT_ON   = 2'd1,
    COLLECT_DONE = 2'd2
  } collect_e;

  typedef struct packed {
    logic signed [MUL_W-1:0] rr;
    logic signed [MUL_W-1:0] ii;
    logic signed [MUL_W-1:0] ir;
    logic signed [MUL_W-1:0] ri;
  } prod_t;

  typedef logic signed [PROD_W-1:0] part_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic signed [HEAD_W-1:0] head_t;
  typedef logic signed [COARSE_W-1:0] coarse_t;
  typedef logic signed [PILOT_W-1:0] pilot_t;
  typedef logic signed [PV_W-1:0] pv_t;

  function automatic logic [1:0] quadrant(input logic [1:0] known);
    return {known[1], known[0] ^ known[1]};
  endfunction

  // Sign flip of a rail by one bit of a known symbol
  function automatic pv_t flip(input logic signed [SYM_W-1:0] value, input logic negate);
    return negate ? -PV_W'(value) : PV_W'(value);
  endfunction

  // ===========================================================================
  // Header collection per output
  // ===========================================================================
  // The superframe is at least 96 symbols long, so a block holds at most one
  // header edge per output and the mask needs no chain across lanes.
  collect_e                                collect_q      [2];
  collect_e                                collect_next   [2];
  logic     [            1:0][SYMBOLS-1:0] counted;
  logic                                    header_done;
  logic                                    complete;
  logic                                    hold_off;
  logic     [HDR_COUNT_W-1:0]              headers_q;
  logic     [HDR_COUNT_W-1:0]              headers;
  logic     [  HDR_COUNT_W:0]              headers_needed;

  assign hold_off = loaded && !taken_in;
  assign headers  = taken_in ? '0 : headers_q;
  always_comb begin
    unique case (hdr_avg_in)
      3'd0:    headers_needed = 5'd1;
      3'd1:    headers_needed = 5'd2;
      3'd2:    headers_needed = 5'd4;
      3'd3:    headers_needed = 5'd8;
      default: headers_needed = 5'd16;
    endcase
  end

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      collect_e state;
      logic     start;
      logic     finish;
      state  = taken_in ? COLLECT_IDLE : collect_q[o];
      start  = |first_in[o];
      finish = |last_in[o];
      for (int i = 0; i < SYMBOLS; i++) begin
        logic header;
        header = (ksb_in[o][i].mark == MARK_HEADER);
        unique case (state)
          COLLECT_ON:   counted[o][i] = header && !hold_off;
          COLLECT_IDLE: counted[o][i] = header && start && !first_in[o][i] && !hold_off;
          default:      counted[o][i] = 1'b0;
        endcase
      end
      if (hold_off) collect_next[o] = COLLECT_IDLE;
      else if ((state == COLLECT_IDLE) && start) collect_next[o] = COLLECT_ON;
      else if ((state == COLLECT_ON) && finish) collect_next[o] = COLLECT_DONE;
      else collect_next[o] = state;
    end
    header_done = (collect_next[0] == COLLECT_DONE) && (collect_next[1] == COLLECT_DONE);
    complete = header_done && (({1'b0, headers} + 1'b1) >= headers_needed);
  end

  // Headers short of the count keep their sum in C for the next one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      collect_q <= '{default: COLLECT_IDLE};
      headers_q <= '0;
    end else if (step) begin
      for (int o = 0; o < 2; o++) collect_q[o] <= header_done ? COLLECT_IDLE : collect_next[o];
      if (complete) headers_q <= '0;
      else if (header_done) headers_q <= headers + 1'b1;
      else headers_q <= headers;
    end
  end

  // ===========================================================================
  // Stage 5: differential products and pilot vectors
  // ===========================================================================
  sym_t        [1:0]                   prev_sym_q;
  logic        [1:0][        1:0]      prev_known_q;
  prod_t       [1:0][SYMBOLS-1:0]      prod_q;
  logic        [1:0][SYMBOLS-1:0][1:0] turn_q;
  logic        [1:0][SYMBOLS-1:0]      counted_q;
  hdr_weight_t [1:0][SYMBOLS-1:0]      weight_q;
  pv_t                                 pv_re_q      [SYMBOLS];
  pv_t                                 pv_im_q      [SYMBOLS];

  // The pipeline registers load on the step, so their clock is gated
  logic                                step_clk;

  dl_clkgate u_step_gate (
      .clk    (clk),
      .en     (step),
      .test_en(1'b0),
      .gclk   (step_clk)
  );

  // The gated build leaves the enable to the gate
  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int o = 0; o < 2; o++) begin
        prev_sym_q[o]   <= sym_in[o][SYMBOLS-1];
        prev_known_q[o] <= ksb_in[o][SYMBOLS-1].known;
        for (int i = 0; i < SYMBOLS; i++) begin
          sym_t       now_sym;
          sym_t       old_sym;
          logic [1:0] old_known;
          now_sym   = sym_in[o][i];
          old_sym   = (i == 0) ? prev_sym_q[o] : sym_in[o][i-1];
          old_known = (i == 0) ? prev_known_q[o] : ksb_in[o][i-1].known;
          prod_q[o][i].rr <= now_sym.re * old_sym.re;
          prod_q[o][i].ii <= now_sym.im * old_sym.im;
          prod_q[o][i].ir <= now_sym.im * old_sym.re;
          prod_q[o][i].ri <= now_sym.re * old_sym.im;
          turn_q[o][i]    <= quadrant(ksb_in[o][i].known) - quadrant(old_known);
          weight_q[o][i]  <= weight_in[o][i];
        end
      end

      // r * conj(h) on output 0, where h has parts of +1 or -1
      for (int i = 0; i < SYMBOLS; i++) begin
        logic [1:0] known;
        known = ksb_in[0][i].known;
        if (ksb_in[0][i].mark == MARK_PILOT) begin
          pv_re_q[i] <= flip(sym_in[0][i].re, known[0]) + flip(sym_in[0][i].im, known[1]);
          pv_im_q[i] <= flip(sym_in[0][i].im, known[0]) - flip(sym_in[0][i].re, known[1]);
        end else begin
          pv_re_q[i] <= '0;
          pv_im_q[i] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) counted_q <= '0;
    else if (step) counted_q <= counted;
  end

  // ===========================================================================
  // Stage 6: product sums
  // ===========================================================================
  part_t                               d_re_q    [PAIRS];
  part_t                               d_im_q    [PAIRS];
  logic        [1:0][SYMBOLS-1:0]      mask_q;
  logic        [1:0][SYMBOLS-1:0][1:0] turn2_q;
  hdr_weight_t [1:0][SYMBOLS-1:0]      weight2_q;

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int o = 0; o < 2; o++) begin
        for (int i = 0; i < SYMBOLS; i++) begin
          d_re_q[o*SYMBOLS+i] <= PROD_W'(prod_q[o][i].rr) + PROD_W'(prod_q[o][i].ii);
          d_im_q[o*SYMBOLS+i] <= PROD_W'(prod_q[o][i].ir) - PROD_W'(prod_q[o][i].ri);
        end
      end
      turn2_q   <= turn_q;
      weight2_q <= weight_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) mask_q <= '0;
    else if (step) mask_q <= counted_q;
  end

  // ===========================================================================
  // Stage 7: known modulation removed, weight and collection mask
  // ===========================================================================
  // The weights make the sum the least-squares phase slope of the header.
  // With equal weights it telescopes to the step between header symbols 0
  // and 63, so the equalizer noise on those two symbols would set it.
  z_t z_re_q[PAIRS];
  z_t z_im_q[PAIRS];

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      for (int o = 0; o < 2; o++) begin
        for (int i = 0; i < SYMBOLS; i++) begin
          z_t re;
          z_t im;
          z_t weight;
          weight = Z_W'($signed({1'b0, weight2_q[o][i]}));
          re = Z_W'(d_re_q[o*SYMBOLS+i]) * weight;
          im = Z_W'(d_im_q[o*SYMBOLS+i]) * weight;
          if (!mask_q[o][i]) begin
            z_re_q[o*SYMBOLS+i] <= '0;
            z_im_q[o*SYMBOLS+i] <= '0;
          end else begin
            unique case (turn2_q[o][i])
              2'd0: begin
                z_re_q[o*SYMBOLS+i] <= re;
                z_im_q[o*SYMBOLS+i] <= im;
              end
              2'd1: begin
                z_re_q[o*SYMBOLS+i] <= im;
                z_im_q[o*SYMBOLS+i] <= -re;
              end
              2'd2: begin
                z_re_q[o*SYMBOLS+i] <= -re;
                z_im_q[o*SYMBOLS+i] <= -im;
              end
              default: begin
                z_re_q[o*SYMBOLS+i] <= -im;
                z_im_q[o*SYMBOLS+i] <= re;
              end
            endcase
          end
        end
      end
    end
  end

  // ===========================================================================
  // Header sum in stages 8 to 10, pilot sum in stages 6 to 8
  // ===========================================================================
  head_t  head_re;
  head_t  head_im;
  pilot_t pilot_re;
  pilot_t pilot_im;

  dl_foe_tree #(
      .COUNT(PAIRS),
      .IN_W (Z_W),
      .OUT_W(HEAD_W)
  ) u_head_re (
      .clk  (clk),
      .step (step),
      .in   (z_re_q),
      .total(head_re)
  );

  dl_foe_tree #(
      .COUNT(PAIRS),
      .IN_W (Z_W),
      .OUT_W(HEAD_W)
  ) u_head_im (
      .clk  (clk),
      .step (step),
      .in   (z_im_q),
      .total(head_im)
  );

  dl_foe_tree #(
      .COUNT(SYMBOLS),
      .IN_W (PV_W),
      .OUT_W(PILOT_W)
  ) u_pilot_re (
      .clk  (clk),
      .step (step),
      .in   (pv_re_q),
      .total(pilot_re)
  );

  dl_foe_tree #(
      .COUNT(SYMBOLS),
      .IN_W (PV_W),
      .OUT_W(PILOT_W)
  ) u_pilot_im (
      .clk  (clk),
      .step (step),
      .in   (pv_im_q),
      .total(pilot_im)
  );

  logic [2*PILOT_W-1:0] pilot_late;

  dl_step_delay #(
      .WIDTH(2 * PILOT_W),
      .DEPTH(2)
  ) u_pilot_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  ({pilot_re, pilot_im}),
      .dout (pilot_late)
  );

  // ===========================================================================
  // Block control from stage 5 to stage 10
  // ===========================================================================
  logic [CTRL_W-1:0] ctrl_in;
  logic [CTRL_W-1:0] ctrl_late;
  logic              pilot_any;
  logic              complete_late;
  logic              taken_late;
  logic              pilot_late_any;
  logic              live_late;
  logic              qam_late;
  logic              freeze_late;
  logic              stamp_late;
  logic [       4:0] kp_late;
  logic [       4:0] ki_late;
  logic [       2:0] lock_len_late;
  logic [       2:0] lock_th_late;

  always_comb begin
    pilot_any = 1'b0;
    for (int i = 0; i < SYMBOLS; i++) begin
      if (ksb_in[0][i].mark == MARK_PILOT) pilot_any = 1'b1;
    end
  end

  assign ctrl_in = {
    complete,
    taken_in,
    pilot_any,
    live_in,
    qam_in,
    freeze_in,
    stamp_in,
    kp_shift_in,
    ki_shift_in,
    lock_len_in,
    lock_th_in
  };

  dl_step_delay #(
      .WIDTH(CTRL_W),
      .DEPTH(1 + TREE_DEPTH + 2),
      .CLEAR(1'b1)
  ) u_ctrl_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  (ctrl_in),
      .dout (ctrl_late)
  );

  assign {complete_late, taken_late, pilot_late_any, live_late, qam_late, freeze_late, stamp_late,
          kp_late, ki_late, lock_len_late, lock_th_late} = ctrl_late;

  // ===========================================================================
  // Stage 11: header accumulator and the vector for the angle
  // ===========================================================================
  head_t               coarse_re_q;
  head_t               coarse_im_q;
  coarse_t             vec_re_q;
  coarse_t             vec_im_q;
  head_t               coarse_re_sum;
  head_t               coarse_im_sum;
  logic                load_req;
  logic                update_req;
  logic    [REQ_W-1:0] req_late;

  assign coarse_re_sum = (taken_late ? '0 : coarse_re_q) + head_re;
  assign coarse_im_sum = (taken_late ? '0 : coarse_im_q) + head_im;

  assign load_req = complete_late && live_late && qam_late && !freeze_late;
  assign update_req = !complete_late && pilot_late_any && live_late && qam_late && !freeze_late &&
      stamp_late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coarse_re_q <= '0;
      coarse_im_q <= '0;
    end else if (step) begin
      coarse_re_q <= complete_late ? '0 : coarse_re_sum;
      coarse_im_q <= complete_late ? '0 : coarse_im_sum;
    end
  end

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) begin
      if (complete_late) begin
        vec_re_q <= COARSE_W'(coarse_re_sum >>> VEC_SHIFT);
        vec_im_q <= COARSE_W'(coarse_im_sum >>> VEC_SHIFT);
      end else begin
        vec_re_q <= COARSE_W'($signed(pilot_late[PILOT_W+:PILOT_W]));
        vec_im_q <= COARSE_W'($signed(pilot_late[0+:PILOT_W]));
      end
    end
  end

  // ===========================================================================
  // Stages 12 to 20: angle
  // ===========================================================================
  dl_cordic_vec #(
      .VEC_W(COARSE_W)
  ) u_cordic (
      .clk  (clk),
      .step (step),
      .x_in (vec_re_q),
      .y_in (vec_im_q),
      .angle(angle)
  );

  dl_step_delay #(
      .WIDTH(REQ_W),
      .DEPTH(1 + CORDIC_DEPTH),
      .CLEAR(1'b1)
  ) u_req_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .din  ({load_req, update_req, kp_late, ki_late, lock_len_late, lock_th_late}),
      .dout (req_late)
  );

  assign {load, update, kp_shift, ki_shift, lock_len, lock_th} = req_late;

  // ===========================================================================
  // Load flag and pilot error filter
  // ===========================================================================
  logic        [PERR_W-1:0] perr_q;
  logic        [PERR_W-1:0] error_abs_q;
  logic signed [PERR_W-1:0] error_wide;

  assign error_wide = PERR_W'($signed(angle));

  always_ff @(posedge step_clk) begin
    if (step || CLOCK_GATING) error_abs_q <= (error_wide < 0) ? -error_wide : error_wide;
  end

  // A mapping taken wins over a load in the same step.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= 1'b0;
      perr_q <= PERR_START;
    end else if (step && taken_in) begin
      loaded <= 1'b0;
      perr_q <= PERR_START;
    end else begin
      if (load_made) loaded <= 1'b1;
      if (pilot_made) perr_q <= perr_q - (perr_q >> PERR_SHIFT) + error_abs_q;
    end
  end

  assign perr = PHASE_W'(perr_q >> PERR_SHIFT);

endmodule
