// =============================================================================
// dl_interp.sv : Farrow interpolator, gearbox and elastic buffer
// =============================================================================

module dl_interp
  import dl_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           dl_smp_if.dst     in,
           dl_nco_if.dst     nco,
           dl_itp_if.src     itp,
           dl_blk_if.src     out,
    output logic             rel_next,
           dl_shift_if.gbx   shift_frame,
           dl_shift_if.gbx   shift_eq,
           dl_form_if.gbx    form,
           dl_cfg_if.unit    cfg_if,
           dl_stat_if.interp stat
);

  // Interpolants leave this many sample steps after their input block
  localparam int ITP_DELAY = 6;

  // Pairing, buffer write and release add three cycles
  localparam int LATENCY = ITP_DELAY + 3;

  if (LATENCY > LAT_INTERP) begin : g_latency_budget
    $error("dl_interp latency exceeds LAT_INTERP");
  end

  logic step;

  assign step = in.step;

  // ===========================================================================
  // Interpolator
  // ===========================================================================
  logic     [CNT_W-1:0] itp_count;
  logic                 itp_on_time;
  itp_blk_t             itp_data;

  dl_interp_farrow u_farrow (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (step),
      .in_data    (in.data),
      .nco_count  (nco.count),
      .nco_on_time(nco.on_time),
      .nco_base   (nco.base),
      .nco_mu     (nco.mu),
      .itp_count  (itp_count),
      .itp_on_time(itp_on_time),
      .itp_data   (itp_data)
  );

  assign itp.count   = itp_count;
  assign itp.on_time = itp_on_time;
  assign itp.data    = itp_data;

  // ===========================================================================
  // Block sideband aligned with the interpolants
  // ===========================================================================
  logic [ITP_DELAY-1:0]             mark_line;
  logic [ITP_DELAY-1:0][GAIN_W-1:0] gain_line;
  logic [ITP_DELAY-1:0][LOCK_W-1:0] lock_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_line <= '0;
      gain_line <= '0;
      lock_line <= '0;
    end else if (step) begin
      mark_line <= {mark_line[ITP_DELAY-2:0], in.cfg_mark};
      gain_line <= {gain_line[ITP_DELAY-2:0], in.agc_gain};
      lock_line <= {lock_line[ITP_DELAY-2:0], nco.lock};
    end
  end

  // ===========================================================================
  // Gearbox and elastic buffer
  // ===========================================================================
  dl_interp_gbx u_gbx (
      .clk         (clk),
      .rst_n       (rst_n),
      .step        (step),
      .itp_count   (itp_count),
      .itp_on_time (itp_on_time),
      .itp_data    (itp_data),
      .cfg_mark    (mark_line[ITP_DELAY-1]),
      .agc_gain    (gain_line[ITP_DELAY-1]),
      .ted_lock    (lock_line[ITP_DELAY-1]),
      .frame_req   (shift_frame.req),
      .frame_target(shift_frame.target),
      .frame_dir   (shift_frame.dir),
      .frame_done  (shift_frame.done),
      .frame_reject(shift_frame.reject),
      .eq_req      (shift_eq.req),
      .eq_target   (shift_eq.target),
      .eq_dir      (shift_eq.dir),
      .eq_done     (shift_eq.done),
      .eq_reject   (shift_eq.reject),
      .rel_next    (rel_next),
      .out_data    (out.data),
      .out_sb      (out.sb),
      .start_cnt   (form.start_cnt),
      .start_seq   (form.start_seq),
      .rel_seq     (form.rel_seq),
      .rel_valid   (form.rel_valid),
      .eb_slip     (stat.eb_slip),
      .eb_slip_syms(stat.eb_slip_syms),
      .shift_done  (stat.shift_done)
  );

  // All steps of one domain are equal copies, and the unit has no setting.
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{nco.step, itp.step, out.step, form.step, cfg_if.cfg, cfg_if.pend,
                    cfg_if.smp_pend, cfg_if.target};
  // verilator lint_on UNUSEDSIGNAL

endmodule
