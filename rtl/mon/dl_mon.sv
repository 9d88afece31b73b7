// =============================================================================
// dl_mon.sv : acquisition state machine, SNR, counters and interrupt
// =============================================================================

module dl_mon
  import dl_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          dp_rst_n,
           dl_frm_if.dst  frm,
           dl_err_if.dst  err,
           dl_cpr_if.dst  cpr,
           dl_stat_if.mon stat,
           dl_ctl_if.mon  ctl,
           dl_cfg_if.unit cfg_if,
           dl_mon_if.mon  regs,
    output logic          irq
);

  // ===========================================================================
  // Status bits and counters
  // ===========================================================================
  localparam int ST_EB_SLIP = 0;
  localparam int ST_FIFO_DROP = 1;
  localparam int ST_TED_CLAMP = 2;
  localparam int ST_FOE_CLAMP = 3;
  localparam int ST_FRAME_LOSS = 4;
  localparam int ST_CYCLE_SLIP = 5;
  localparam int ST_SING = 6;
  localparam int ST_CENT_SHIFT = 7;
  localparam int ST_ACQ_RESTART = 8;
  localparam int ST_TRACK = 9;
  localparam int ST_ACQ_TIMEOUT = 10;
  localparam int ST_SLIP_BURST = 11;
  localparam int ST_SNR_LOW = 12;
  localparam int ST_SNAP_DONE = 16;
  localparam int ST_LOAD_DONE = 17;
  localparam int ST_SNAP_CANCEL = 18;
  localparam int ST_LOAD_CANCEL = 19;
  localparam int ST_COMMIT_DONE = 20;
  localparam int ST_NV_UPDATE = 21;

  localparam int CNT_EB_SLIP = 0;
  localparam int CNT_FIFO_DROP = 1;
  localparam int CNT_LOCK = 2;
  localparam int CNT_LOSS = 3;
  localparam int CNT_CENT_SHIFT = 4;
  localparam int CNT_SING = 5;
  localparam int CNT_CYCLE_SLIP = 6;
  localparam int CNT_RESTART = 7;
  localparam int CNT_HDR_SEEN = 8;
  localparam int CNT_HDR_MISS = 9;
  localparam int CNT_SLIP_SYMS = 10;
  localparam int CNT_SHIFT_DONE = 11;
  localparam int CNT_CSLIP_X = 12;
  localparam int CNT_CSLIP_Y = 13;
  localparam int NUM_COUNT = 14;
  localparam int COUNT_W = 16;

  localparam int DWELL_W = 16;
  localparam int WINDOW_W = 10;
  localparam int BURST_W = 8;

  localparam int PAIRS = 2 * SYMBOLS;
  localparam int PAIR_SHIFT = $clog2(PAIRS);
  localparam int GROUP = 8;
  localparam int GROUPS = (PAIRS + GROUP - 1) / GROUP;
  localparam int ABS_W = ERR_W + 1;
  localparam int GROUP_W = ABS_W + $clog2(GROUP);
  localparam int LEVEL_W = ABS_W + PAIR_SHIFT;
  localparam int RDE_COUNT_W = 15;
  localparam int RDE_SUM_W = LEVEL_W + RDE_COUNT_W;
  localparam int RDE_MEAN_W = 9;

  // ===========================================================================
  // Live blocks
  // ===========================================================================
  // Void blocks fill the pipeline after a reset and carry no sideband, so the
  // state machine, the named-block compares and the estimator skip them.
  logic live_step;
  logic block_valid;

  assign live_step   = frm.step && frm.sb.live;
  assign block_valid = frm.valid && frm.sb.live;

  // ===========================================================================
  // Active configuration at this stage
  // ===========================================================================
  // Only the acquisition group of the set is used at this stage
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t cfg;
  logic cfg_applied;
  /* verilator lint_on UNUSEDSIGNAL */

  dl_cfg_stage #(
      .SAMPLE(1'b0)
  ) u_cfg_stage (
      .clk      (clk),
      .rst_n    (dp_rst_n),
      .step     (live_step),
      .seq      (frm.sb.seq),
      .start_cnt(2'd0),
      .cfg_if   (cfg_if),
      .active   (cfg),
      .applied  (cfg_applied)
  );

  // ===========================================================================
  // Power estimator
  // ===========================================================================
  logic [NV_W-1:0] nv_cand;
  logic            nv_ready;
  logic            nv_take;
  logic            snr_low;

  assign nv_take = block_valid && frm.sf_start && nv_ready;

  dl_mon_snr u_snr (
      .clk      (clk),
      .rst_n    (rst_n),
      .dp_rst_n (dp_rst_n),
      .step     (frm.step),
      .valid    (block_valid),
      .sf_start (frm.sf_start),
      .r        (frm.r),
      .ksb      (frm.ksb),
      .snr_floor(cfg.snr_floor),
      .nv_take  (nv_take),
      .sig      (regs.sig),
      .noise    (regs.noise),
      .est_count(regs.est_count),
      .nv_cand  (nv_cand),
      .nv_ready (nv_ready),
      .snr_low  (snr_low)
  );

  // ===========================================================================
  // Acquisition state machine
  // ===========================================================================
  acq_e               state;
  acq_e               state_next;
  logic [DWELL_W-1:0] blocks;
  logic [DWELL_W-1:0] blocks_now;
  logic [DWELL_W-1:0] dwell;
  logic [DWELL_W-1:0] timeout;
  logic               lock_ok;
  logic               advance;
  logic               timed_out;
  logic               loss_seen;
  logic               loss_now;
  logic               burst_now;
  logic               lapse;
  logic               restart;
  logic               stay_end;
  logic               enter_track;
  logic               qam;

  assign qam = fmt_is_qam(cfg.fmt);

  // Steps in the state, counting this one
  assign blocks_now = (blocks == '1) ? blocks : blocks + 1'b1;

  always_comb begin
    dwell   = '0;
    timeout = '0;
    for (int s = 0; s < NUM_ACQ; s++) begin
      if (state == acq_e'(s)) begin
        dwell   = cfg.dwell[s];
        timeout = cfg.timeout[s];
      end
    end
  end

  logic rde_ready;
  logic [RDE_MEAN_W-1:0] rde_mean;
  logic sep_ok;

  always_comb begin
    unique case (state)
      ACQ_AGC:    lock_ok = stat.agc_settled;
      ACQ_TIMING: lock_ok = frm.sb.ted_lock < cfg.ted_lock_thresh;
      ACQ_CMA:    lock_ok = sep_ok;
      ACQ_RDE:    lock_ok = rde_ready && (rde_mean <= cfg.rde_thresh);
      ACQ_FRAME:  lock_ok = stat.frame_lock && (qam || stat.foe_final);
      ACQ_FOE_DA: lock_ok = stat.foe_loaded && (stat.foe_perr <= cfg.da_bound);
      default:    lock_ok = 1'b0;
    endcase
  end

  assign loss_now = loss_seen || stat.frame_loss;

  // Steps in ACQ_TRACK without superframe lock, counting this one
  logic [DWELL_W-1:0] unlocked;
  logic [DWELL_W-1:0] unlocked_now;
  logic [DWELL_W-1:0] frame_timeout;

  assign frame_timeout = cfg.timeout[ACQ_FRAME];
  assign unlocked_now = stat.frame_lock ? '0 : (unlocked == '1) ? unlocked : unlocked + 1'b1;
  assign lapse = (state == ACQ_TRACK) && (frame_timeout != '0) && (unlocked_now >= frame_timeout);

  assign advance = (state != ACQ_TRACK) && (blocks_now >= dwell) && lock_ok;
  assign timed_out = (state != ACQ_TRACK) && !advance && (timeout != '0) && (blocks_now >= timeout);

  always_comb begin
    restart    = 1'b0;
    state_next = state;
    unique case (state)
      ACQ_AGC:    state_next = ACQ_TIMING;
      ACQ_TIMING: state_next = ACQ_CMA;
      ACQ_CMA:    state_next = qam ? ACQ_RDE : ACQ_FRAME;
      ACQ_RDE:    state_next = ACQ_FRAME;
      ACQ_FRAME:  state_next = qam ? ACQ_FOE_DA : ACQ_TRACK;
      ACQ_FOE_DA: state_next = ACQ_TRACK;
      default:    state_next = ACQ_AGC;
    endcase
    if (state == ACQ_TRACK) begin
      restart    = loss_now || burst_now || snr_low || lapse;
      state_next = restart ? ACQ_AGC : ACQ_TRACK;
    end else if (timed_out) begin
      restart    = 1'b1;
      state_next = ACQ_AGC;
    end else if (!advance) begin
      state_next = state;
    end
  end

  assign enter_track = (state_next == ACQ_TRACK) && (state != ACQ_TRACK);
  assign stay_end    = (state_next != state) || restart;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      state    <= ACQ_AGC;
      blocks   <= '0;
      unlocked <= '0;
    end else if (live_step) begin
      state    <= state_next;
      blocks   <= stay_end ? '0 : blocks_now;
      unlocked <= (state == ACQ_TRACK && !restart) ? unlocked_now : '0;
    end
  end

  // Loss pulses between steps
  always_ff @(posedge clk) begin
    if (!dp_rst_n) loss_seen <= 1'b0;
    else if (live_step) loss_seen <= 1'b0;
    else if (stat.frame_loss) loss_seen <= 1'b1;
  end

  // ===========================================================================
  // Equalizer error level for the RDE lock test
  // ===========================================================================
  // The level of a step reaches the window two steps later, after the lane
  // sums and the group sums.
  function automatic logic [ABS_W-1:0] magnitude(input logic signed [ERR_W-1:0] value);
    logic signed [ABS_W-1:0] wide;
    wide = ABS_W'(value);
    return wide[ABS_W-1] ? ABS_W'(-wide) : ABS_W'(wide);
  endfunction

  logic [GROUP_W-1:0] group_q [GROUPS];
  logic [LEVEL_W-1:0] level_q;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      group_q <= '{default: '0};
      level_q <= '0;
    end else if (live_step) begin
      for (int g = 0; g < GROUPS; g++) begin
        logic [GROUP_W-1:0] sum;
        sum = '0;
        for (int k = 0; k < GROUP; k++) begin
          int index;
          index = g * GROUP + k;
          if (err.valid && index < PAIRS) begin
            err_t e;
            e   = err.e[index/SYMBOLS][index%SYMBOLS];
            sum = sum + GROUP_W'(magnitude(e.re)) + GROUP_W'(magnitude(e.im));
          end
        end
        group_q[g] <= sum;
      end
      begin
        logic [LEVEL_W-1:0] total;
        total = '0;
        for (int g = 0; g < GROUPS; g++) total = total + LEVEL_W'(group_q[g]);
        level_q <= total;
      end
    end
  end

  // Windows of 2^rde_window steps, restarted in every state
  logic [RDE_COUNT_W-1:0] rde_count;
  logic [  RDE_SUM_W-1:0] rde_sum;
  logic [  RDE_SUM_W-1:0] rde_total;
  logic [RDE_COUNT_W-1:0] rde_last;
  logic                   rde_close;

  assign rde_total = rde_sum + RDE_SUM_W'(level_q);
  assign rde_last  = RDE_COUNT_W'((1 << cfg.rde_window) - 1);
  // A window made smaller by a commit closes at the next step
  assign rde_close = (rde_count >= rde_last);

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      rde_count <= '0;
      rde_sum   <= '0;
      rde_ready <= 1'b0;
      rde_mean  <= '0;
    end else if (live_step) begin
      if (stay_end) begin
        rde_count <= '0;
        rde_sum   <= '0;
        rde_ready <= 1'b0;
      end else if (rde_close) begin
        rde_count <= '0;
        rde_sum   <= '0;
        rde_ready <= 1'b1;
        rde_mean  <= RDE_MEAN_W'(rde_total >> (PAIR_SHIFT + int'(cfg.rde_window)));
      end else begin
        rde_count <= rde_count + 1'b1;
        rde_sum   <= rde_total;
      end
    end
  end

  // ===========================================================================
  // Separation test of the equalizer outputs
  // ===========================================================================
  logic sep_decided;
  logic sep_mixed;

  dl_mon_sep u_sep (
      .clk    (clk),
      .rst_n  (dp_rst_n),
      .step   (live_step),
      .restart(stay_end),
      .live   (cpr.sb.live),
      .r      (cpr.r),
      .decided(sep_decided),
      .mixed  (sep_mixed)
  );

  // ACQ_CMA ends only after a decision of separated outputs in its stay
  always_ff @(posedge clk) begin
    if (!dp_rst_n) sep_ok <= 1'b0;
    else if (live_step && stay_end) sep_ok <= 1'b0;
    else if (live_step && sep_decided) sep_ok <= !sep_mixed;
  end

  // ===========================================================================
  // Slip burst window
  // ===========================================================================
  logic [WINDOW_W-1:0] window_pos;
  logic [ BURST_W-1:0] window_slips;
  logic [ BURST_W-1:0] slips_now;
  logic                cslip_seen;
  logic                cslip_now;

  // Cycle slips between steps
  always_ff @(posedge clk) begin
    if (!dp_rst_n) cslip_seen <= 1'b0;
    else if (live_step) cslip_seen <= 1'b0;
    else if (|stat.frame_cslip) cslip_seen <= 1'b1;
  end

  assign cslip_now = cslip_seen || (|stat.frame_cslip);

  always_comb begin
    logic [BURST_W:0] total;
    logic [BURST_W:0] events;
    events    = (BURST_W + 1)'(frm.sb.slip) + (BURST_W + 1)'(cslip_now);
    total     = (window_pos == '0) ? events : (BURST_W + 1)'(window_slips) + events;
    slips_now = total[BURST_W] ? '1 : total[BURST_W-1:0];
    burst_now = (state == ACQ_TRACK) && (cfg.slip_burst != '0) && (slips_now >= cfg.slip_burst);
  end

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      window_pos   <= '0;
      window_slips <= '0;
    end else if (live_step) begin
      if (state != ACQ_TRACK) begin
        window_pos   <= '0;
        window_slips <= '0;
      end else begin
        window_pos   <= window_pos + 1'b1;
        window_slips <= slips_now;
      end
    end
  end

  // ===========================================================================
  // Controls
  // ===========================================================================
  logic ted_run_next;
  logic smp_change;
  logic smp_hit;

  assign ted_run_next = (state_next != ACQ_AGC);
  assign smp_change   = live_step && (ted_run_next != ctl.ted_run);
  assign smp_hit      = regs.form_step && seq_in(regs.start_seq, regs.start_cnt, ctl.smp_target);

  logic                    equalize_next;
  logic                    frame_next;
  err_mode_e               err_mode_next;
  logic                    kick_request;
  logic                    kick_odd;
  kick_e                   kick_next;

  // Output release, held for DD-LMS to converge in 16QAM and 64QAM
  logic      [DWELL_W-1:0] track_steps;
  logic                    release_next;

  assign track_steps = (state == ACQ_TRACK) ? blocks_now : '0;
  assign release_next = (state_next == ACQ_TRACK) &&
      (ctl.track || !qam || (track_steps >= cfg.dwell[ACQ_TRACK]));

  assign equalize_next = (state_next == ACQ_CMA) || (state_next == ACQ_RDE) || frame_next;
  assign frame_next    = (state_next == ACQ_FRAME) || (state_next == ACQ_FOE_DA) ||
      (state_next == ACQ_TRACK);

  // Kicks of a stay in ACQ_CMA, real first
  assign kick_request = sep_decided && sep_mixed && (state == ACQ_CMA) &&
      (state_next == ACQ_CMA) && !restart;
  assign kick_next = !kick_request ? KICK_NONE : kick_odd ? KICK_CPLX : KICK_REAL;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) kick_odd <= 1'b0;
    else if (live_step && stay_end) kick_odd <= 1'b0;
    else if (live_step && kick_request) kick_odd <= !kick_odd;
  end

  // QPSK keeps CMA in every state
  always_comb begin
    err_mode_next = ERR_CMA;
    if (qam) begin
      if (state_next == ACQ_TRACK) err_mode_next = ERR_DD;
      else if (state_next == ACQ_RDE || state_next == ACQ_FRAME || state_next == ACQ_FOE_DA)
        err_mode_next = ERR_RDE;
    end
  end

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      ctl.state     <= ACQ_AGC;
      ctl.eq_run    <= 1'b0;
      ctl.eq_init   <= 1'b0;
      ctl.eq_kick   <= KICK_NONE;
      ctl.err_mode  <= ERR_CMA;
      ctl.foe_run   <= 1'b0;
      ctl.frame_run <= 1'b0;
      ctl.track     <= 1'b0;
    end else if (live_step) begin
      ctl.state     <= state_next;
      ctl.eq_run    <= equalize_next;
      ctl.eq_init   <= (state_next == ACQ_CMA) && (state != ACQ_CMA);
      ctl.eq_kick   <= kick_next;
      ctl.err_mode  <= err_mode_next;
      ctl.foe_run   <= frame_next;
      ctl.frame_run <= frame_next;
      ctl.track     <= release_next;
    end
  end

  // Sample-domain request; a new request replaces a pending one
  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      ctl.agc_run    <= 1'b1;
      ctl.ted_run    <= 1'b0;
      ctl.smp_pend   <= 1'b0;
      ctl.smp_target <= '0;
    end else if (smp_change) begin
      ctl.agc_run    <= 1'b1;
      ctl.ted_run    <= ted_run_next;
      ctl.smp_pend   <= 1'b1;
      ctl.smp_target <= frm.sb.seq + seq_t'(LEAD_K);
    end else if (ctl.smp_pend && smp_hit) begin
      ctl.smp_pend <= 1'b0;
    end
  end

  // ===========================================================================
  // Noise variance handover
  // ===========================================================================
  logic [NV_W-1:0] nv_est;
  logic            nv_valid;

  always_ff @(posedge clk) begin
    if (!dp_rst_n) begin
      nv_est   <= '0;
      nv_valid <= 1'b0;
    end else if (live_step && nv_take) begin
      nv_est   <= nv_cand;
      nv_valid <= 1'b1;
    end
  end

  assign ctl.nv        = nv_valid ? nv_est : cfg.nv_default;
  assign regs.nv       = ctl.nv;
  assign regs.nv_valid = nv_valid;
  assign regs.state    = state;

  // ===========================================================================
  // Events, counters and interrupt
  // ===========================================================================
  logic                              acq_step;
  logic [         31:0]              status_set;
  logic [NUM_COUNT-1:0][COUNT_W-1:0] count_add;

  assign acq_step = live_step && dp_rst_n;

  always_comb begin
    status_set                 = '0;
    status_set[ST_EB_SLIP]     = stat.eb_slip;
    status_set[ST_FIFO_DROP]   = stat.fifo_drop;
    status_set[ST_TED_CLAMP]   = stat.ted_clamp;
    status_set[ST_FOE_CLAMP]   = stat.foe_clamp;
    status_set[ST_FRAME_LOSS]  = stat.frame_loss || (acq_step && lapse);
    status_set[ST_CYCLE_SLIP]  = |stat.frame_cslip;
    status_set[ST_SING]        = stat.sing_event;
    status_set[ST_CENT_SHIFT]  = stat.cent_shift;
    status_set[ST_ACQ_RESTART] = acq_step && restart;
    status_set[ST_TRACK]       = acq_step && enter_track;
    status_set[ST_ACQ_TIMEOUT] = acq_step && timed_out;
    status_set[ST_SLIP_BURST]  = acq_step && burst_now;
    status_set[ST_SNR_LOW]     = acq_step && (state == ACQ_TRACK) && snr_low;
    status_set[ST_SNAP_DONE]   = regs.snap_done;
    status_set[ST_LOAD_DONE]   = regs.load_done;
    status_set[ST_SNAP_CANCEL] = regs.snap_cancel;
    status_set[ST_LOAD_CANCEL] = regs.load_cancel;
    status_set[ST_COMMIT_DONE] = regs.commit_done;
    status_set[ST_NV_UPDATE]   = acq_step && nv_take;
  end

  always_comb begin
    count_add                 = '0;
    count_add[CNT_EB_SLIP]    = COUNT_W'(stat.eb_slip);
    count_add[CNT_FIFO_DROP]  = COUNT_W'(stat.fifo_drop);
    count_add[CNT_LOCK]       = COUNT_W'(acq_step && enter_track);
    count_add[CNT_LOSS]       = COUNT_W'(stat.frame_loss || (acq_step && lapse));
    count_add[CNT_CENT_SHIFT] = COUNT_W'(stat.cent_shift);
    count_add[CNT_SING]       = COUNT_W'(stat.sing_event);
    count_add[CNT_CYCLE_SLIP] = COUNT_W'(stat.frame_cslip[0]) + COUNT_W'(stat.frame_cslip[1]);
    count_add[CNT_RESTART]    = COUNT_W'(acq_step && restart);
    count_add[CNT_HDR_SEEN]   = COUNT_W'(stat.frame_hdr_seen);
    count_add[CNT_HDR_MISS]   = COUNT_W'(stat.frame_hdr_miss);
    count_add[CNT_SLIP_SYMS]  = stat.eb_slip ? COUNT_W'(stat.eb_slip_syms) : '0;
    count_add[CNT_SHIFT_DONE] = COUNT_W'(stat.shift_done);
    count_add[CNT_CSLIP_X]    = COUNT_W'(stat.frame_cslip[0]);
    count_add[CNT_CSLIP_Y]    = COUNT_W'(stat.frame_cslip[1]);
  end

  dl_mon_events #(
      .NUM_COUNT(NUM_COUNT),
      .COUNT_W  (COUNT_W)
  ) u_events (
      .clk         (clk),
      .rst_n       (rst_n),
      .status_set  (status_set),
      .status_clear(regs.status_clear),
      .irq_mask    (regs.irq_mask),
      .count_add   (count_add),
      .count_clear (regs.count_clear),
      .status      (regs.status),
      .count       (regs.count),
      .irq         (irq)
  );

endmodule
