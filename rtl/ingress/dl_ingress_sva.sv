// =============================================================================
// dl_ingress_sva.sv : ingress assertions, bound into dl_ingress
// =============================================================================

module dl_ingress_sva
  import dl_pkg::*;
  import dl_ingress_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            step,
    input logic                            in_valid,
    input logic     [  IN_DATA_W-1:0]      in_q,
    input smp_blk_t                        out_data,
    input logic     [     GAIN_W-1:0]      out_gain,
    input logic                            out_mark,
    input logic                            applied,
    input logic                            mark_pend,
    input logic     [     GAIN_W-1:0]      gain_now,
    input logic                            settled,
    input logic                            iq_hold,
    input logic     [            1:0][9:0] iq_gain_est,
    input logic     [            1:0][9:0] iq_phase_est,
    input logic                            agc_update,
    input logic                            zone_skip,
    input logic                            search_on,
    input seq_t                            search_bound,
    input seq_t                            start_seq,
    input logic     [            1:0]      start_cnt,
    input logic                            dc_restart,
    input logic                            dc_update,
    input logic                            dc_clear,
    input logic     [DC_GROWTH_W-1:0]      dc_growth,
    input logic     [ DC_COUNT_W-1:0]      dc_count,
    input logic     [ DC_MEANS_W-1:0]      dc_mean
);

  // ===========================================================================
  // Block stepping
  // ===========================================================================
  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n) !in_valid |=> $stable(in_q));

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n) !step |=> $stable(
      out_data
  ) && $stable(
      out_gain
  ) && $stable(
      out_mark
  ));

  a_gain_at_step :
  assert property (@(posedge clk) disable iff (!rst_n) !step |=> $stable(gain_now));

  // ===========================================================================
  // Configuration mark
  // ===========================================================================
  a_mark_taken :
  assert property (@(posedge clk) disable iff (!rst_n) step |=> !mark_pend);

  a_mark_pending :
  assert property (@(posedge clk) disable iff (!rst_n) applied && !step |=> mark_pend);

  // ===========================================================================
  // Zero blocks after reset
  // ===========================================================================
  int unsigned steps_since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) steps_since_reset <= 0;
    else if (step && steps_since_reset < LAT_INGRESS) steps_since_reset <= steps_since_reset + 1;
  end

  a_zero_until_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      steps_since_reset < LAT_INGRESS |-> out_data == '0 && out_gain == '0 && !out_mark);

  // ===========================================================================
  // Frozen loops hold their estimates
  // ===========================================================================
  a_iq_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) step && iq_hold |=> $stable(
      iq_gain_est
  ) && $stable(
      iq_phase_est
  ));

  a_agc_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) step && !agc_update |=> $stable(gain_now));

  // ===========================================================================
  // Superframe zones
  // ===========================================================================
  // The start of a new lattice is found before the gearbox reaches it
  a_zone_search_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) search_on |-> !seq_ge(
      start_seq + seq_t'(start_cnt), search_bound
  ));

  // ===========================================================================
  // DC leak gear and mean
  // ===========================================================================
  logic dc_restarted;

  always_ff @(posedge clk) begin
    if (!rst_n) dc_restarted <= 1'b0;
    else if (step && dc_restart) dc_restarted <= 1'b1;
  end

  a_dc_restart_once :
  assert property (@(posedge clk) disable iff (!rst_n) step && dc_restart |-> !dc_restarted);

  a_dc_growth_range :
  assert property (@(posedge clk) disable iff (!rst_n) dc_growth >= DC_GROWTH_W'(DC_GROWTH_FIRST));

  // The gear restart at the first lattice keeps the mean unless it clears it
  a_dc_mean_on_update :
  assert property (@(posedge clk) disable iff (!rst_n) !dc_update && !dc_clear |=> $stable(
      dc_mean
  ));

  a_dc_clear_at_restart :
  assert property (@(posedge clk) disable iff (!rst_n) dc_clear |-> step && dc_restart);

  c_dc_clear :
  cover property (@(posedge clk) disable iff (!rst_n) dc_clear);

  a_dc_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_growth < DC_GROWTH_W'(DC_GROWTH_MAX) |-> 32'(dc_count) < (32'd1 << dc_growth));

  a_dc_growth_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dc_restarted |-> dc_growth == DC_GROWTH_W'(DC_GROWTH_MAX) && dc_count == '0);

  c_dc_restart :
  cover property (@(posedge clk) disable iff (!rst_n) step && dc_restart);

  c_zone_skip :
  cover property (@(posedge clk) disable iff (!rst_n) step && zone_skip);

  c_settled :
  cover property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $rose(settled));

endmodule

bind dl_ingress dl_ingress_sva u_ingress_sva (
    .clk(clk),
    .rst_n(rst_n),
    .step(step),
    .in_valid(in_valid),
    .in_q(in_q),
    .out_data(out.data),
    .out_gain(out.agc_gain),
    .out_mark(out.cfg_mark),
    .applied(applied),
    .mark_pend(mark_pend),
    .gain_now(stat.agc_gain),
    .settled(stat.agc_settled),
    .iq_hold(u_iq.set_update.valid && (!u_iq.set_update.iq_en ||
             (!u_iq.set_update.iq_override && (u_iq.set_update.iq_freeze || zone_skip)))),
    .iq_gain_est(stat.iq_gain_est),
    .iq_phase_est(stat.iq_phase_est),
    .agc_update(u_agc.update_m6),
    .zone_skip(zone_skip),
    .search_on(u_sf.search_on),
    .search_bound(u_sf.search_bound),
    .start_seq(form.start_seq),
    .start_cnt(form.start_cnt),
    .dc_restart(dc_restart),
    .dc_update(u_dc.update),
    .dc_clear(u_dc.clear_now),
    .dc_growth(u_dc.growth_q),
    .dc_count(u_dc.count_q),
    .dc_mean({u_dc.mean_q[0][0], u_dc.mean_q[0][1], u_dc.mean_q[1][0], u_dc.mean_q[1][1]})
);
