// =============================================================================
// dl_ted_sva.sv : timing NCO assertions, bound into dl_ted
// =============================================================================

module dl_ted_sva
  import dl_pkg::*;
  import dl_ted_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              step,
    input logic                              started,
    input step_t                             step_size,
    input logic  [    CNT_W-1:0]             count,
    input logic                              on_time,
    input logic  [ITP_LANES-1:0][BASE_W-1:0] base,
    input logic  [ITP_LANES-1:0][  MU_W-1:0] mu,
    input res_t                              residual,
    input logic                              loop_run,
    input logic                              integ_hold,
    input logic  [    INT_W-1:0]             integ
);

  // ===========================================================================
  // Count and step range
  // ===========================================================================
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      started |-> count >= CNT_W'(CNT_LO) && count <= CNT_W'(CNT_HI));

  a_count_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !started |-> count == '0 && on_time);

  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_size >= step_t'(STEP_MIN) && step_size <= step_t'(STEP_MAX));

  a_residual_range :
  assert property (@(posedge clk) disable iff (!rst_n) residual <= res_t'(2) << NCO_FRAC);

  // ===========================================================================
  // Integrator at a limit and in a stopped loop
  // ===========================================================================
  a_integ_hold :
  assert property (@(posedge clk) disable iff (!rst_n) step && loop_run && integ_hold |=> $stable(
      integ
  ));

  a_integ_clear :
  assert property (@(posedge clk) disable iff (!rst_n) step && !loop_run |=> integ == '0);

  c_integ_hold :
  cover property (@(posedge clk) disable iff (!rst_n) step && loop_run && integ_hold);

  // ===========================================================================
  // Strobe parity and stepping
  // ===========================================================================
  a_parity :
  assert property (@(posedge clk) disable iff (!rst_n) step |=> on_time == ($past(
      on_time
  ) ^ $past(
      count[0]
  )));

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) !step |=> $stable(
      count
  ) && $stable(
      on_time
  ) && $stable(
      base
  ) && $stable(
      mu
  ));

  c_count_high :
  cover property (@(posedge clk) disable iff (!rst_n) started && count == CNT_W'(LANES + 1));

  c_count_low :
  cover property (@(posedge clk) disable iff (!rst_n) started && count < CNT_W'(LANES - 1));

  // ===========================================================================
  // Bases per lane
  // ===========================================================================
  for (genvar m = 0; m < ITP_LANES; m++) begin : g_lane
    localparam int LOW = (m > 0) ? m - 1 : 0;
    localparam int HIGH = ((5 * m) / 4 + 2 < LANES - 1) ? (5 * m) / 4 + 2 : LANES - 1;

    a_base_high :
    assert property (@(posedge clk) disable iff (!rst_n)
        CNT_W'(m) < count |-> base[m] <= BASE_W'(HIGH));

    if (LOW > 0) begin : g_low
      a_base_low :
      assert property (@(posedge clk) disable iff (!rst_n)
          CNT_W'(m) < count |-> base[m] >= BASE_W'(LOW));
    end

    a_unused_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        CNT_W'(m) >= count |-> base[m] == '0 && mu[m] == '0);

    if (m > 0) begin : g_order
      a_base_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          CNT_W'(m) < count |-> base[m] >= base[m-1]);
    end
  end

endmodule

bind dl_ted dl_ted_sva u_ted_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .step      (nco.step),
    .started   (u_nco.started),
    .step_size (step_size),
    .count     (nco.count),
    .on_time   (nco.on_time),
    .base      (nco.base),
    .mu        (nco.mu),
    .residual  (u_nco.residual),
    .loop_run  (u_loop.run),
    .integ_hold(u_loop.integ_hold),
    .integ     (u_loop.integ)
);
