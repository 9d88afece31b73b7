// =============================================================================
// dl_frame_slip.sv : pilot cycle-slip decisions and correction tags
// =============================================================================

module dl_frame_slip
  import dl_pkg::*;
#(
    localparam int S        = SYMBOLS,
    localparam int SPAN     = 128,
    localparam int NEVENT   = (S + 15) / 16,
    localparam int TAG_SYMS = (SEG_BLOCKS + 1) * S,
    localparam int IDX_W    = $clog2(TAG_SYMS),
    localparam int DIST_W   = IDX_W + 1,
    localparam int SLOTS    = (S < 4) ? S : 4
) (
    input logic clk,
    input logic rst_n,
    input logic step,
    input logic run,

    // Stage 1 block
    input logic                  live,
    input sym_blk_t              r,
    input ksb_blk_t              ksb,
    input logic     [1:0][S-1:0] jump,

    // Correction tags of the block leaving the segment buffer
    output logic [1:0][S-1:0][1:0] seg_tag,

    // Slip in the block of this step, per output
    output logic [1:0] slip
);

  typedef logic [1:0][S-1:0][1:0] tag_blk_t;

  function automatic logic [1:0] quad_idx(input logic [1:0] code);
    return {code[1], code[1] ^ code[0]};
  endfunction

  function automatic logic [DIST_W-1:0] age(input logic [DIST_W-1:0] distance);
    logic [DIST_W:0] sum;
    sum = (DIST_W + 1)'(distance) + (DIST_W + 1)'(S);
    return sum[DIST_W] ? '1 : sum[DIST_W-1:0];
  endfunction

  // ===========================================================================
  // Decision state per output
  // ===========================================================================
  // Distances count symbols back from the last lane of the latest block.
  logic [1:0]                        primed_q;
  logic [1:0][       1:0]            turn_q;
  logic [1:0][       1:0]            total_q;
  logic [1:0]                        flag_on_q;
  logic [1:0][DIST_W-1:0]            flag_dist_q;
  logic [1:0]                        pend_on_q;
  logic [1:0][       1:0]            pend_quad_q;
  logic [1:0][DIST_W-1:0]            prev_dist_q;

  logic [1:0]                        primed_d;
  logic [1:0][       1:0]            turn_d;
  logic [1:0][       1:0]            total_d;
  logic [1:0]                        flag_on_d;
  logic [1:0][DIST_W-1:0]            flag_dist_d;
  logic [1:0]                        pend_on_d;
  logic [1:0][       1:0]            pend_quad_d;
  logic [1:0][DIST_W-1:0]            prev_dist_d;

  // Slip events of the block, the pilot places are read by the checker
  logic [1:0][NEVENT-1:0]            event_on;
  logic [1:0][NEVENT-1:0][IDX_W-1:0] event_start;
  logic [1:0][NEVENT-1:0][      1:0] event_turn;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][NEVENT-1:0][IDX_W-1:0] event_pilot;
  logic [1:0]                        pilot_any;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Pilot cone per lane
  // ===========================================================================
  // A pilot is a QPSK point in every format, so the quadrant centres of r*conj(p) are the
  // diagonals of r, and the cone is tested on r without the product.
  localparam int MAG_W = SYM_W;
  localparam int CONE_W = MAG_W + 6;

  logic [1:0][S-1:0] in_cone;

  always_comb begin
    logic [ MAG_W-1:0] mag_re;
    logic [ MAG_W-1:0] mag_im;
    logic [CONE_W-1:0] gap;
    logic [CONE_W-1:0] sum;

    for (int o = 0; o < 2; o++) begin
      for (int l = 0; l < S; l++) begin
        mag_re = r[o][l].re[SYM_W-1] ? MAG_W'(-r[o][l].re) : MAG_W'(r[o][l].re);
        mag_im = r[o][l].im[SYM_W-1] ? MAG_W'(-r[o][l].im) : MAG_W'(r[o][l].im);
        gap = (mag_re > mag_im) ? CONE_W'(mag_re - mag_im) : CONE_W'(mag_im - mag_re);
        sum = CONE_W'(mag_re) + CONE_W'(mag_im);
        in_cone[o][l] = (gap << 4) < (sum << 3) + sum;
      end
    end
  end

  // ===========================================================================
  // Pilot slots
  // ===========================================================================
  // The pilots of an output are found by priority encoders, and only the
  // first SLOTS of them go through the decision rules, so the chain between
  // the state registers holds SLOTS decisions instead of one per lane. At the
  // least pilot period of 16 symbols a block holds at most NEVENT pilots of
  // an output, and a further pilot is flagged for the checker.
  logic [1:0][    S-1:0]             pilot_mask;
  logic [1:0][    S-1:0]             jump_mask;
  logic [1:0][    S-1:0][       1:0] lane_quad;
  logic [1:0][SLOTS-1:0]             slot_on;
  logic [1:0][SLOTS-1:0][     S-1:0] slot_lane;
  logic [1:0][  SLOTS:0][     S-1:0] window;
  logic [1:0][  SLOTS:0]             window_jump;
  logic [1:0][  SLOTS:0][DIST_W-1:0] window_dist;
  logic [1:0][SLOTS-1:0][       1:0] slot_quad;
  logic [1:0][SLOTS-1:0]             slot_cone;
  logic [1:0][SLOTS-1:0][DIST_W-1:0] slot_here;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0]                        pilot_over;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      for (int l = 0; l < S; l++) begin
        pilot_mask[o][l] = run && live && ksb[o][l].mark == MARK_PILOT;
        jump_mask[o][l] = run && live && jump[o][l];
        lane_quad[o][l] = quad_idx({r[o][l].im[SYM_W-1], r[o][l].re[SYM_W-1]}) -
            quad_idx(ksb[o][l].known);
      end
    end
  end

  // Lowest remaining pilot per slot
  always_comb begin
    logic [S-1:0] remain;

    for (int o = 0; o < 2; o++) begin
      remain = pilot_mask[o];
      for (int k = 0; k < SLOTS; k++) begin
        slot_on[o][k] = |remain;
        for (int l = 0; l < S; l++) begin
          slot_lane[o][k][l] = remain[l] && !(|(remain & ((S'(1) << l) - S'(1))));
        end
        remain = remain & ~slot_lane[o][k];
      end
      pilot_over[o] = |remain;
    end
  end

  // Lanes up to each slot, the last window runs to the end of the block
  always_comb begin
    logic [S-1:0] upto;
    logic [S-1:0] taken;
    logic [S-1:0] flagged;
    logic         later;

    for (int o = 0; o < 2; o++) begin
      taken = '0;
      for (int k = 0; k <= SLOTS; k++) begin
        for (int l = 0; l < S; l++) begin
          upto[l] = (k == SLOTS) || !slot_on[o][k] || (|(slot_lane[o][k] >> l));
        end
        window[o][k] = upto & ~taken;
        taken = upto;

        flagged = jump_mask[o] & window[o][k];
        window_jump[o][k] = |flagged;
        window_dist[o][k] = '0;
        for (int l = 0; l < S; l++) begin
          later = (l < S - 1) && (|(flagged >> (l + 1)));
          if (flagged[l] && !later) window_dist[o][k] = window_dist[o][k] | DIST_W'(S - 1 - l);
        end
      end

      for (int k = 0; k < SLOTS; k++) begin
        slot_quad[o][k] = '0;
        slot_cone[o][k] = 1'b0;
        slot_here[o][k] = '0;
        for (int l = 0; l < S; l++) begin
          if (slot_lane[o][k][l]) begin
            slot_quad[o][k] = slot_quad[o][k] | lane_quad[o][l];
            slot_cone[o][k] = slot_cone[o][k] | in_cone[o][l];
            slot_here[o][k] = slot_here[o][k] | DIST_W'(S - 1 - l);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Pilot decisions in slot order
  // ===========================================================================
  always_comb begin
    logic              primed;
    logic [       1:0] turn;
    logic [       1:0] total;
    logic              flag_on;
    logic [DIST_W-1:0] flag_dist;
    logic              pend_on;
    logic [       1:0] pend_quad;
    logic [DIST_W-1:0] prev_dist;
    logic [DIST_W-1:0] here;
    logic [       1:0] quad;
    logic              is_slip;
    logic              kept;
    logic [DIST_W-1:0] start;
    logic              placed;

    primed      = 1'b0;
    turn        = '0;
    total       = '0;
    flag_on     = 1'b0;
    flag_dist   = '0;
    pend_on     = 1'b0;
    pend_quad   = '0;
    prev_dist   = '0;
    here        = '0;
    quad        = '0;
    is_slip     = 1'b0;
    kept        = 1'b0;
    start       = '0;
    placed      = 1'b0;
    event_on    = '0;
    event_start = '0;
    event_pilot = '0;
    event_turn  = '0;
    pilot_any   = '0;
    primed_d    = '0;
    turn_d      = '0;
    total_d     = '0;
    flag_on_d   = '0;
    flag_dist_d = '0;
    pend_on_d   = '0;
    pend_quad_d = '0;
    prev_dist_d = '0;

    for (int o = 0; o < 2; o++) begin
      primed       = primed_q[o] && run;
      turn         = turn_q[o];
      total        = total_q[o];
      flag_on      = flag_on_q[o];
      flag_dist    = age(flag_dist_q[o]);
      pend_on      = pend_on_q[o];
      pend_quad    = pend_quad_q[o];
      prev_dist    = age(prev_dist_q[o]);
      pilot_any[o] = |pilot_mask[o];

      for (int k = 0; k <= SLOTS; k++) begin
        // Jump flags up to and including the pilot of the slot
        if (window_jump[o][k]) begin
          flag_on   = 1'b1;
          flag_dist = window_dist[o][k];
        end

        if (k < SLOTS && slot_on[o][k]) begin
          here    = slot_here[o][k];
          quad    = slot_quad[o][k];
          is_slip = 1'b0;
          kept    = 1'b0;
          start   = flag_dist;

          if (!primed && !slot_cone[o][k]) begin
            kept = 1'b1;
          end else if (!primed) begin
            primed  = 1'b1;
            turn    = quad;
            pend_on = 1'b0;
          end else if (quad == turn) begin
            pend_on = 1'b0;
          end else if (!slot_cone[o][k]) begin
            kept = 1'b1;
          end else if (flag_on) begin
            is_slip = 1'b1;
          end else if (pend_on && pend_quad == quad) begin
            is_slip = 1'b1;
            start   = prev_dist;
          end else begin
            pend_on   = 1'b1;
            pend_quad = quad;
          end

          // The correction stays within the segment buffer
          if (start > here + DIST_W'(SPAN - 1)) start = here + DIST_W'(SPAN - 1);

          if (is_slip) begin
            placed = 1'b0;
            for (int e = 0; e < NEVENT; e++) begin
              if (!placed && !event_on[o][e]) begin
                event_on[o][e]    = 1'b1;
                event_start[o][e] = IDX_W'(start);
                event_pilot[o][e] = IDX_W'(here);
                event_turn[o][e]  = quad - turn;
                placed            = 1'b1;
              end
            end
            total   = total + quad - turn;
            turn    = quad;
            pend_on = 1'b0;
          end

          // Outside the cone the pilot leaves flag, pend and prev alone
          if (!kept) begin
            flag_on   = 1'b0;
            prev_dist = here;
          end
        end
      end

      primed_d[o]    = primed;
      turn_d[o]      = turn;
      total_d[o]     = total;
      flag_on_d[o]   = flag_on;
      flag_dist_d[o] = flag_dist;
      pend_on_d[o]   = pend_on;
      pend_quad_d[o] = pend_quad;
      prev_dist_d[o] = prev_dist;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      primed_q    <= '0;
      turn_q      <= '0;
      total_q     <= '0;
      flag_on_q   <= '0;
      flag_dist_q <= '0;
      pend_on_q   <= '0;
      pend_quad_q <= '0;
      prev_dist_q <= '0;
    end else if (step) begin
      primed_q    <= primed_d;
      turn_q      <= turn_d;
      total_q     <= total_d;
      flag_on_q   <= flag_on_d & {2{run}};
      flag_dist_q <= flag_dist_d;
      pend_on_q   <= pend_on_d & {2{run}};
      pend_quad_q <= pend_quad_d;
      prev_dist_q <= prev_dist_d;
    end
  end

  // Pulse in the cycle after the step
  always_ff @(posedge clk) begin
    if (!rst_n) slip <= '0;
    else slip <= step ? {|event_on[1], |event_on[0]} : '0;
  end

  // ===========================================================================
  // Correction tags beside the segment buffer
  // ===========================================================================
  // Index 0 of the tag line is block age 1, and the line ends with the block
  // that the segment buffer shows at its output.
  function automatic logic [1:0] tag_step(input logic [NEVENT-1:0] on,
                                          input logic [NEVENT-1:0][IDX_W-1:0] start,
                                          input logic [NEVENT-1:0][1:0] turn, input int index);
    logic [1:0] sum;
    sum = '0;
    for (int e = 0; e < NEVENT; e++) begin
      if (on[e] && index <= int'(start[e])) sum = sum + turn[e];
    end
    return sum;
  endfunction

  tag_blk_t [SEG_BLOCKS:0] tag_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_line <= '0;
    end else if (step) begin
      for (int o = 0; o < 2; o++) begin
        for (int l = 0; l < S; l++) begin
          tag_line[0][o][l] <= total_q[o] + tag_step(
              event_on[o], event_start[o], event_turn[o], S - 1 - l
          );
          for (int k = 1; k <= SEG_BLOCKS; k++) begin
            tag_line[k][o][l] <= tag_line[k-1][o][l] +
                tag_step(event_on[o], event_start[o], event_turn[o], k * S + S - 1 - l);
          end
        end
      end
    end
  end

  assign seg_tag = tag_line[SEG_BLOCKS];

endmodule
