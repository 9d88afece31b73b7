// =============================================================================
// dl_cpr_sva.sv : dl_cpr checker, bound into every instance
// =============================================================================

module dl_cpr_sva
  import dl_pkg::*;
#(
    localparam int WS_W = 27
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   step,
    input logic                                   live_in,
    input logic                                   sum_live,
    input logic                                   unwrap_live,
    input logic     [1:0][   WS_W-1:0]            run_re,
    input logic     [1:0][   WS_W-1:0]            run_im,
    input logic     [1:0][        1:0]            carry,
    input logic     [1:0]                         delta      [2][SYMBOLS],
    input sym_blk_t                               out_r,
    input logic     [1:0][SYMBOLS-1:0][DEC_W-1:0] out_dec,
    input phase_t   [1:0][SYMBOLS-1:0]            out_theta,
    input logic     [1:0][SYMBOLS-1:0]            out_jump,
    input fmt_blk_t                               out_fmt
);

  // ===========================================================================
  // Void blocks leave the loop state alone
  // ===========================================================================
  a_sum_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(step && sum_live) |=> $stable(
      run_re
  ) && $stable(
      run_im
  ));

  a_carry_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !(step && unwrap_live) |=> $stable(carry));

  a_live_order :
  assert property (@(posedge clk) disable iff (!rst_n) unwrap_live |-> live_in);

  // ===========================================================================
  // Decisions name the nearest level of the lane's grid
  // ===========================================================================
  function automatic logic nearest(input logic [1:0] fmt, input logic signed [SYM_W-1:0] value,
                                   input logic [2:0] level);
    int grid_step;
    int levels;
    int offset;
    grid_step = (fmt == FMT_16QAM) ? 64 : (fmt == FMT_64QAM) ? 32 : 128;
    levels = 256 / grid_step;
    if (int'(level) >= levels) return 1'b0;
    offset = int'(value) - (2 * int'(level) - levels + 1) * grid_step;
    if (offset >= -grid_step && offset < grid_step) return 1'b1;
    return (int'(level) == levels - 1 && int'(value) >= 256) || (level == 0 && int'(value) < -256);
  endfunction

  // ===========================================================================
  // Quadrant steps are one quarter turn at most
  // ===========================================================================
  for (genvar p = 0; p < 2; p++) begin : g_pol
    for (genvar n = 0; n < SYMBOLS; n++) begin : g_lane
      a_delta_code :
      assert property (@(posedge clk) disable iff (!rst_n) step |=> delta[p][n] != 2'b10);

      a_dec_matches_r :
      assert property (@(posedge clk) disable iff (!rst_n) step |=> nearest(
          $past(out_fmt[p][n]), out_r[p][n].re, out_dec[p][n][2:0]
      ) && nearest(
          $past(out_fmt[p][n]), out_r[p][n].im, out_dec[p][n][5:3]
      ));
    end
  end

  // ===========================================================================
  // Output held between steps
  // ===========================================================================
  a_output_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !step |=> $stable(
      out_r
  ) && $stable(
      out_dec
  ) && $stable(
      out_theta
  ) && $stable(
      out_jump
  ));

  c_jump :
  cover property (@(posedge clk) disable iff (!rst_n) step && (out_jump != '0));

endmodule

bind dl_cpr dl_cpr_sva u_cpr_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .step       (in.step),
    .live_in    (live_in),
    .sum_live   (u_window.u_slide.live_q[1]),
    .unwrap_live(u_unwrap.live_q),
    .run_re     ({u_window.u_slide.run_q[1][0], u_window.u_slide.run_q[0][0]}),
    .run_im     ({u_window.u_slide.run_q[1][1], u_window.u_slide.run_q[0][1]}),
    .carry      ({u_unwrap.carry_q[1], u_unwrap.carry_q[0]}),
    .delta      (u_unwrap.delta_q),
    .out_r      (out.r),
    .out_dec    (out.dec),
    .out_theta  (out.theta),
    .out_jump   (out.jump),
    .out_fmt    (fmt_late)
);
