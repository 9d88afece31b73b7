// =============================================================================
// tb_mon.sv : dl_mon acquisition sequence and error mode testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_mon;
  import dl_pkg::*;

  localparam int STEPS = 800;

  // ===========================================================================
  // Clock, resets and unit
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;
  logic dp_rst_n;
  logic irq;

  always #1 clk = ~clk;

  dl_frm_if frm_if ();
  dl_err_if err_if ();
  dl_cpr_if cpr_if ();
  dl_stat_if stat_if ();
  dl_ctl_if ctl_if ();
  dl_cfg_if cfg_if ();
  dl_mon_if regs_if ();

  dl_mon u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .dp_rst_n(dp_rst_n),
      .frm     (frm_if),
      .err     (err_if),
      .cpr     (cpr_if),
      .stat    (stat_if),
      .ctl     (ctl_if),
      .cfg_if  (cfg_if),
      .regs    (regs_if),
      .irq     (irq)
  );

  int log_fd;
  int passed = 0;
  int failed = 0;
  int shown = 0;

  // ===========================================================================
  // Reference controls of a state
  // ===========================================================================
  function automatic err_mode_e expected_mode(acq_e state, int fmt);
    if (fmt != 1 && fmt != 2) return ERR_CMA;
    if (state == ACQ_TRACK) return ERR_DD;
    if (state == ACQ_RDE || state == ACQ_FRAME || state == ACQ_FOE_DA) return ERR_RDE;
    return ERR_CMA;
  endfunction

  function automatic acq_e next_state(acq_e state, int fmt);
    bit qam;
    qam = (fmt == 1 || fmt == 2);
    unique case (state)
      ACQ_AGC:    return ACQ_TIMING;
      ACQ_TIMING: return ACQ_CMA;
      ACQ_CMA:    return qam ? ACQ_RDE : ACQ_FRAME;
      ACQ_RDE:    return ACQ_FRAME;
      ACQ_FRAME:  return qam ? ACQ_FOE_DA : ACQ_TRACK;
      ACQ_FOE_DA: return ACQ_TRACK;
      default:    return ACQ_TRACK;
    endcase
  endfunction

  // ===========================================================================
  // Inputs of a run
  // ===========================================================================
  // Both resets held, the configuration cleared but for the format and the
  // fields every run needs, every step input idle. A run sets its own
  // dwells, limits and status inputs after this.
  task automatic idle_inputs(int fmt);
    rst_n                      = 1'b0;
    dp_rst_n                   = 1'b0;
    cfg_if.cfg                 = '0;
    cfg_if.cfg.fmt             = fmt_e'(fmt);
    cfg_if.cfg.ted_lock_thresh = 8'd10;
    cfg_if.cfg.nv_default      = 16'd100;
    cfg_if.pend                = 1'b0;
    cfg_if.smp_pend            = 1'b0;
    cfg_if.target              = '0;
    frm_if.step                = 1'b0;
    frm_if.sb                  = '0;
    frm_if.valid               = 1'b0;
    frm_if.sf_start            = 1'b0;
    frm_if.abort               = 1'b0;
    frm_if.r                   = '0;
    frm_if.dec                 = '0;
    frm_if.ksb                 = '0;
    err_if.valid               = 1'b0;
    err_if.e                   = '0;
    cpr_if.sb                  = '0;
    cpr_if.r                   = '0;
    stat_if.agc_settled        = 1'b1;
    stat_if.frame_lock         = 1'b0;
    stat_if.foe_loaded         = 1'b1;
    stat_if.foe_perr           = '0;
    stat_if.foe_final          = 1'b1;
  endtask

  task automatic release_resets();
    repeat (4) @(posedge clk);
    #0.5;
    rst_n    = 1'b1;
    dp_rst_n = 1'b1;
  endtask

  // With the cpr inputs idle every separation window finds the outputs
  // separated. The first decision of a stay in ACQ_CMA comes in its step 259,
  // so the lock test of ACQ_CMA holds from step 260 on.
  localparam int CMA_FIRST_OK = 260;

  // Release of the output at the end of a step
  function automatic bit release_next(acq_e state, acq_e state_next, bit track, int fmt,
                                      int in_state, int dwell);
    bit qam;
    qam = (fmt == 1 || fmt == 2);
    if (state_next != ACQ_TRACK) return 0;
    return track || !qam || ((state == ACQ_TRACK) ? in_state : 0) >= dwell;
  endfunction

  // ===========================================================================
  // One run: dwell per state, frame lock after a number of steps in ACQ_FRAME
  // ===========================================================================
  // The frequency of dl_foe settles final_after steps after ACQ_FRAME is
  // entered, and only QPSK waits for it there.
  task automatic run(int fmt, int frame_after, int final_after, int frame_timeout, string name);
    acq_e state;
    acq_e state_next;
    int   in_state;
    int   in_frame;
    bit   track;
    int   run_failed;
    int   restarts;
    int   dwell      [NUM_ACQ];
    run_failed = 0;
    restarts   = 0;
    for (int s = 0; s < NUM_ACQ; s++) dwell[s] = $urandom_range(6);
    // A one-step window of zero error first closes in the first step of ACQ_RDE
    if (dwell[ACQ_RDE] < 2) dwell[ACQ_RDE] = 2;
    $fwrite(log_fd, "X %s %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", name, fmt, frame_timeout,
            dwell[0], dwell[1], dwell[2], dwell[3], dwell[4], dwell[5], dwell[6]);

    idle_inputs(fmt);
    for (int s = 0; s < NUM_ACQ; s++) cfg_if.cfg.dwell[s] = 16'(dwell[s]);
    cfg_if.cfg.timeout[ACQ_FRAME] = 16'(frame_timeout);
    release_resets();

    state    = ACQ_AGC;
    in_state = 0;
    in_frame = 0;
    track    = 0;
    for (int k = 0; k < STEPS; k++) begin
      @(posedge clk);
      #0.5;
      frm_if.step    = 1'b1;
      frm_if.sb.live = 1'b1;
      frm_if.sb.seq  = seq_t'(k);
      stat_if.frame_lock = (state == ACQ_FRAME) && (in_state >= frame_after);
      stat_if.foe_final  = (state >= ACQ_FRAME) && (in_frame >= final_after);

      // Controls seen in this step belong to the state of this step
      if (ctl_if.state != state || ctl_if.err_mode != expected_mode(
              state, fmt
          ) || ctl_if.eq_run != (state >= ACQ_CMA) || ctl_if.foe_run != (state >= ACQ_FRAME) ||
              ctl_if.frame_run != (state >= ACQ_FRAME) || ctl_if.track != track) begin
        run_failed++;
        if (shown < 8) begin
          $display("%s step %0d: state %s mode %0d, expected %s mode %0d", name, k,
                   ctl_if.state.name(), ctl_if.err_mode, state.name(), expected_mode(state, fmt));
          shown++;
        end
      end

      @(negedge clk);
      $fwrite(log_fd, "S %0d %0d %0d %0d %0d %0d %0d %0d\n", stat_if.frame_lock, stat_if.foe_final,
              ctl_if.state, ctl_if.err_mode, ctl_if.eq_run, ctl_if.foe_run, ctl_if.frame_run,
              ctl_if.track);

      // Reference transition at the end of the step
      in_state++;
      if (state >= ACQ_FRAME) in_frame++;
      state_next = state;
      if (state != ACQ_TRACK) begin
        bit lock;
        lock = (state != ACQ_FRAME) ||
            (stat_if.frame_lock && (fmt == 1 || fmt == 2 || stat_if.foe_final));
        if (state == ACQ_CMA) lock = (in_state >= CMA_FIRST_OK);
        if (in_state >= dwell[state] && lock) begin
          state_next = next_state(state, fmt);
        end else if (state == ACQ_FRAME && frame_timeout != 0 && in_state >= frame_timeout) begin
          state_next = ACQ_AGC;
          in_frame   = 0;
          restarts++;
        end
      end
      track = release_next(state, state_next, track, fmt, in_state, dwell[ACQ_TRACK]);
      if (state_next != state) in_state = 0;
      state = state_next;
    end
    @(posedge clk);
    #0.5 frm_if.step = 1'b0;

    if (state != ACQ_TRACK && frame_timeout == 0) run_failed++;
    if (run_failed == 0) passed++;
    else failed++;
    $display("%s: final state %s, %0d restarts, %0d step errors", name, state.name(), restarts,
             run_failed);
  endtask

  // ===========================================================================
  // Lock lapse: frame lock lost in ACQ_TRACK without frame_loss
  // ===========================================================================
  // The first stay in ACQ_TRACK has a gap one step shorter than the ACQ_FRAME
  // timeout, a few locked steps, and then no lock, which restarts exactly
  // timeout steps later. The second stay keeps the lock.
  localparam int CNT_LOCK = 2;
  localparam int CNT_LOSS = 3;
  localparam int CNT_RESTART = 7;
  localparam int ST_FRAME_LOSS = 4;
  localparam int ST_ACQ_RESTART = 8;
  localparam int ST_ACQ_TIMEOUT = 10;

  task automatic run_lapse(int fmt, int frame_timeout, int gap_at, string name);
    acq_e state;
    int   in_state;
    int   in_track;
    int   visits;
    int   unlocked;
    int   run_failed;
    int   restart_step;
    int   expected_step;
    acq_e state_next;
    bit   track;
    run_failed    = 0;
    track         = 0;
    visits        = 0;
    unlocked      = 0;
    restart_step  = -1;
    expected_step = -1;
    $fwrite(log_fd, "X %s %0d %0d 2 2 2 2 1 2 2\n", name, fmt, frame_timeout);

    idle_inputs(fmt);
    for (int s = 0; s < NUM_ACQ; s++) cfg_if.cfg.dwell[s] = 16'd2;
    // ACQ_FRAME locks in its first step, ahead of a timeout of one step
    cfg_if.cfg.dwell[ACQ_FRAME]   = 16'd1;
    cfg_if.cfg.timeout[ACQ_FRAME] = 16'(frame_timeout);
    release_resets();

    state    = ACQ_AGC;
    in_state = 0;
    in_track = 0;
    for (int k = 0; k < STEPS; k++) begin
      bit lock;
      @(posedge clk);
      #0.5;
      if (restart_step < 0 && visits == 1 && ctl_if.state == ACQ_AGC) restart_step = k - 1;
      lock = (state == ACQ_FRAME);
      if (state == ACQ_TRACK) begin
        lock = 1'b1;
        if (visits == 1) begin
          if (in_track >= gap_at && in_track < gap_at + frame_timeout - 1) lock = 1'b0;
          if (in_track >= gap_at + frame_timeout + 3) lock = 1'b0;
        end
      end
      frm_if.step        = 1'b1;
      frm_if.sb.live     = 1'b1;
      frm_if.sb.seq      = seq_t'(k);
      stat_if.frame_lock = lock;

      if (ctl_if.state != state || ctl_if.track != track) begin
        run_failed++;
        if (shown < 8) begin
          $display("%s step %0d: state %s, expected %s", name, k, ctl_if.state.name(),
                   state.name());
          shown++;
        end
      end

      @(negedge clk);
      $fwrite(log_fd, "S %0d %0d %0d %0d %0d %0d %0d %0d\n", stat_if.frame_lock, stat_if.foe_final,
              ctl_if.state, ctl_if.err_mode, ctl_if.eq_run, ctl_if.foe_run, ctl_if.frame_run,
              ctl_if.track);

      // Reference transition at the end of the step
      in_state++;
      state_next = state;
      if (state == ACQ_TRACK) begin
        in_track++;
        unlocked = lock ? 0 : unlocked + 1;
        if (unlocked >= frame_timeout) begin
          expected_step = k;
          state_next    = ACQ_AGC;
        end
      end else if (in_state >= ((state == ACQ_FRAME) ? 1 : 2) && (state != ACQ_FRAME || lock) &&
                   (state != ACQ_CMA || in_state >= CMA_FIRST_OK)) begin
        state_next = next_state(state, fmt);
        if (state_next == ACQ_TRACK) begin
          visits++;
          in_track = 0;
          unlocked = 0;
        end
      end
      track = release_next(state, state_next, track, fmt, in_state, 2);
      if (state_next != state) in_state = 0;
      state = state_next;
    end
    @(posedge clk);
    #0.5 frm_if.step = 1'b0;
    stat_if.frame_lock = 1'b0;

    if (restart_step != expected_step || expected_step < 0) run_failed++;
    if (state != ACQ_TRACK || visits != 2) run_failed++;
    if (regs_if.count[CNT_LOSS] != 16'd1 || regs_if.count[CNT_RESTART] != 16'd1 ||
        regs_if.count[CNT_LOCK] != 16'd2) begin
      run_failed++;
    end
    if (!regs_if.status[ST_FRAME_LOSS] || !regs_if.status[ST_ACQ_RESTART] ||
        regs_if.status[ST_ACQ_TIMEOUT]) begin
      run_failed++;
    end
    if (run_failed == 0) passed++;
    else failed++;
    $display(
        "%s: restart in step %0d, expected %0d, losses %0d, restarts %0d, status %h, %0d errors",
        name, restart_step, expected_step, regs_if.count[CNT_LOSS], regs_if.count[CNT_RESTART],
        regs_if.status, run_failed);
  endtask

  // ===========================================================================
  // Lock tests of ACQ_RDE and ACQ_FOE_DA against a reference of the windows
  // ===========================================================================
  localparam int PAIRS = 2 * SYMBOLS;
  localparam int PAIR_SHIFT = $clog2(PAIRS);

  task automatic run_lock(int fmt, int window, int thresh, int bound, int rde_fall, int da_fall,
                          int timeout, string name);
    acq_e state;
    int   in_state;
    int   run_failed;
    int   restarts;
    int   count;
    int   sum;
    int   ready;
    int   mean;
    int   level      [STEPS+2];
    int   loaded_at;
    int   rde_from;
    int   visits     [NUM_ACQ];
    run_failed = 0;
    restarts   = 0;
    count      = 0;
    sum        = 0;
    ready      = 0;
    mean       = 0;
    loaded_at  = -1;
    rde_from   = -1;
    visits     = '{default: 0};

    idle_inputs(fmt);
    cfg_if.cfg.rde_window = 4'(window);
    cfg_if.cfg.rde_thresh = 9'(thresh);
    cfg_if.cfg.da_bound   = 16'(bound);
    for (int s = 0; s < NUM_ACQ; s++) cfg_if.cfg.dwell[s] = 16'd2;
    cfg_if.cfg.timeout[ACQ_RDE] = 16'(timeout);
    cfg_if.cfg.timeout[ACQ_FOE_DA] = 16'(timeout);
    stat_if.foe_loaded = 1'b0;
    stat_if.foe_perr = 16'hFFFF;
    release_resets();
    level[0] = 0;
    level[1] = 0;

    state    = ACQ_AGC;
    in_state = 0;
    for (int k = 0; k < STEPS; k++) begin
      int lock;
      int next;
      int scale;
      @(posedge clk);
      #0.5;
      frm_if.step        = 1'b1;
      frm_if.sb.live     = 1'b1;
      frm_if.sb.seq      = seq_t'(k);
      stat_if.frame_lock = (state == ACQ_FRAME);

      // Error falls to zero over rde_fall steps from the first entry of
      // ACQ_RDE, with an empty block at times
      if (rde_from < 0) scale = 120;
      else scale = (k - rde_from >= rde_fall) ? 0 : 120 * (rde_fall - (k - rde_from)) / rde_fall;
      err_if.valid = ($urandom_range(7) != 0);
      level[k+2]   = 0;
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          int re;
          int im;
          re = $urandom_range(2 * scale) - scale;
          im = $urandom_range(2 * scale) - scale;
          if ($urandom_range(15) == 0) re = -128;
          err_if.e[p][n].re = ERR_W'(re);
          err_if.e[p][n].im = ERR_W'(im);
          if (err_if.valid) level[k+2] += ((re < 0) ? -re : re) + ((im < 0) ? -im : im);
        end
      end

      // Pilot error falls after the load, which comes in ACQ_FOE_DA
      if (state == ACQ_FOE_DA && loaded_at < 0 && in_state >= 3) loaded_at = k;
      stat_if.foe_loaded = (loaded_at >= 0) && (k < loaded_at + da_fall + 40);
      stat_if.foe_perr = (loaded_at < 0) ? 16'hFFFF :
          16'((k - loaded_at >= da_fall) ? 100 : 4000 - (3900 * (k - loaded_at)) / da_fall);

      if (ctl_if.state != state) begin
        run_failed++;
        if (shown < 8) begin
          $display("%s step %0d: state %s, expected %s", name, k, ctl_if.state.name(),
                   state.name());
          shown++;
        end
      end
      @(negedge clk);

      // Reference transition and window at the end of the step
      in_state++;
      next = state;
      unique case (state)
        ACQ_RDE:    lock = (ready != 0) && (mean <= thresh);
        ACQ_FOE_DA: lock = stat_if.foe_loaded && (int'(stat_if.foe_perr) <= bound);
        ACQ_TRACK:  lock = 0;
        ACQ_CMA:    lock = (in_state >= CMA_FIRST_OK);
        default:    lock = 1;
      endcase
      if (state != ACQ_TRACK) begin
        if (in_state >= 2 && lock != 0) begin
          next = next_state(state, fmt);
        end else if ((state == ACQ_RDE || state == ACQ_FOE_DA) && timeout != 0 &&
                     in_state >= timeout) begin
          next = ACQ_AGC;
          restarts++;
        end
      end
      if (next != state) begin
        count = 0;
        sum   = 0;
        ready = 0;
      end else if (count == (1 << window) - 1) begin
        mean  = (sum + level[k]) >> (PAIR_SHIFT + window);
        ready = 1;
        count = 0;
        sum   = 0;
      end else begin
        count++;
        sum += level[k];
      end
      if (next != state) begin
        visits[next]++;
        in_state = 0;
        if (next == ACQ_RDE && rde_from < 0) rde_from = k + 1;
        if (next == ACQ_AGC) loaded_at = -1;
      end
      state = acq_e'(next);
    end
    @(posedge clk);
    #0.5 frm_if.step = 1'b0;
    err_if.valid = 1'b0;

    if (run_failed == 0) passed++;
    else failed++;
    $display("%s: final state %s, %0d restarts, %0d entries of ACQ_RDE, %0d step errors", name,
             state.name(), restarts, visits[ACQ_RDE], run_failed);
  endtask

  // ===========================================================================
  // SNR floor committed between the close of an estimate and its test
  // ===========================================================================
  localparam int HDR_BLOCKS = 64 / SYMBOLS;
  localparam int SF_BLOCKS = HDR_BLOCKS + 8;
  localparam int SNR_LAT = 7 + ($clog2(SYMBOLS) + 1) / 2;
  // First tested superframe, after the stay in ACQ_CMA
  localparam int SNR_FIRST_SF = (CMA_FIRST_OK + 8 + SF_BLOCKS - 1) / SF_BLOCKS;

  task automatic run_snr_commit(int target_offset, string name);
    int first_close;
    int tested_close;
    int restart_step;
    int tracking;
    first_close  = SNR_FIRST_SF * SF_BLOCKS + HDR_BLOCKS - 1;
    tested_close = first_close + SF_BLOCKS;
    restart_step = -1;
    tracking     = 0;

    idle_inputs(FMT_QPSK);
    for (int s = 0; s < NUM_ACQ; s++) cfg_if.cfg.dwell[s] = 16'd2;
    stat_if.frame_lock = 1'b1;
    release_resets();

    // The floor applies after block first_close + target_offset
    cfg_if.cfg.snr_floor = 16'h0100;
    cfg_if.pend          = 1'b1;
    cfg_if.target        = seq_t'(first_close + target_offset);

    for (int k = 0; k < tested_close + SNR_LAT + 8; k++) begin
      int position;
      @(posedge clk);
      #0.5;
      if (ctl_if.state == ACQ_TRACK) tracking = 1;
      if (tracking != 0 && restart_step < 0 && ctl_if.state == ACQ_AGC) restart_step = k - 1;
      if (k > first_close + target_offset) cfg_if.pend = 1'b0;

      // Header blocks whose correlation cancels, so every estimate is all noise
      position        = k % SF_BLOCKS;
      frm_if.step     = 1'b1;
      frm_if.sb.live  = 1'b1;
      frm_if.sb.seq   = seq_t'(k);
      frm_if.valid    = 1'b1;
      frm_if.sf_start = (position == 0);
      for (int q = 0; q < 2; q++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          frm_if.r[q][n].re      = SYM_W'(64);
          frm_if.r[q][n].im      = '0;
          frm_if.ksb[q][n].mark  = (position < HDR_BLOCKS) ? MARK_HEADER : MARK_DATA;
          frm_if.ksb[q][n].known = {1'b0, n[0]};
        end
      end
    end
    @(posedge clk);
    #0.5;
    frm_if.step  = 1'b0;
    frm_if.valid = 1'b0;
    cfg_if.pend  = 1'b0;

    if (restart_step == tested_close + SNR_LAT) passed++;
    else failed++;
    $display("%s: restart in step %0d, expected %0d", name, restart_step, tested_close + SNR_LAT);
  endtask

  // ===========================================================================
  // Separation test and kicks in ACQ_CMA
  // ===========================================================================
  // QPSK on the reference ring, separated (mix 0), mixed by a real rotation
  // by pi/4 (mix 1) or with a common power ramp (mix 2), with a little noise.
  // From step separate_at on, when it is not negative, the outputs are
  // separated. The reference sums every step as the windows of the test do,
  // expects the kicks of the decisions in ACQ_CMA, and leaves ACQ_CMA only
  // after a decision of separated outputs.
  localparam int SEP_STEPS = 1100;
  localparam int SEP_LAST = 255;

  function automatic int power_of(int re, int im);
    return (re * re + im * im) >> 7;
  endfunction

  task automatic run_sep(int mix, int cma_dwell, int separate_at, int expected_kicks, string name);
    acq_e   state;
    acq_e   state_next;
    int     in_state;
    int     run_failed;
    int     kicks;
    int     count;
    int     odd;
    int     pending;
    bit     sep_ok;
    longint sum_p;
    longint sum_q;
    longint sum_r;
    longint mean_p;
    longint mean_q;
    longint mean_r;
    longint step_p     [SEP_STEPS];
    longint step_q     [SEP_STEPS];
    longint step_r     [SEP_STEPS];
    kick_e  expected;
    run_failed = 0;
    kicks      = 0;
    count      = 0;
    odd        = 0;
    pending    = -1;
    sep_ok     = 0;
    sum_p      = 0;
    sum_q      = 0;
    sum_r      = 0;
    expected   = KICK_NONE;

    idle_inputs(FMT_QPSK);
    for (int s = 0; s < NUM_ACQ; s++) cfg_if.cfg.dwell[s] = 16'd2;
    cfg_if.cfg.dwell[ACQ_CMA] = 16'(cma_dwell);
    stat_if.frame_lock = 1'b1;
    release_resets();

    state    = ACQ_AGC;
    in_state = 0;
    for (int k = 0; k < SEP_STEPS; k++) begin
      @(posedge clk);
      #0.5;
      frm_if.step    = 1'b1;
      frm_if.sb.live = 1'b1;
      frm_if.sb.seq  = seq_t'(k);
      cpr_if.sb.live = 1'b1;
      step_p[k]      = 0;
      step_q[k]      = 0;
      step_r[k]      = 0;
      for (int n = 0; n < SYMBOLS; n++) begin
        int s1_re;
        int s1_im;
        int s2_re;
        int s2_im;
        int x_re;
        int x_im;
        int y_re;
        int y_im;
        s1_re = $urandom_range(1) ? 128 : -128;
        s1_im = $urandom_range(1) ? 128 : -128;
        s2_re = $urandom_range(1) ? 128 : -128;
        s2_im = $urandom_range(1) ? 128 : -128;
        if (mix == 2) begin
          x_re = s1_re * (k % 256 + 64) / 320;
          x_im = s1_im * (k % 256 + 64) / 320;
          y_re = s2_re * (k % 256 + 64) / 320;
          y_im = s2_im * (k % 256 + 64) / 320;
        end else if (mix == 0 || (separate_at >= 0 && k >= separate_at)) begin
          x_re = s1_re;
          x_im = s1_im;
          y_re = s2_re;
          y_im = s2_im;
        end else begin
          x_re = (s1_re + s2_re) * 181 / 256;
          x_im = (s1_im + s2_im) * 181 / 256;
          y_re = (s1_re - s2_re) * 181 / 256;
          y_im = (s1_im - s2_im) * 181 / 256;
        end
        x_re += $urandom_range(16) - 8;
        x_im += $urandom_range(16) - 8;
        y_re += $urandom_range(16) - 8;
        y_im += $urandom_range(16) - 8;
        cpr_if.r[0][n].re = SYM_W'(x_re);
        cpr_if.r[0][n].im = SYM_W'(x_im);
        cpr_if.r[1][n].re = SYM_W'(y_re);
        cpr_if.r[1][n].im = SYM_W'(y_im);
        step_p[k] += power_of(x_re, x_im);
        step_q[k] += power_of(y_re, y_im);
        step_r[k] += longint'(power_of(x_re, x_im)) * longint'(power_of(y_re, y_im));
      end

      if (ctl_if.state != state || ctl_if.eq_kick != expected) begin
        run_failed++;
        if (shown < 8) begin
          $display("%s step %0d: state %s kick %s, expected %s %s", name, k, ctl_if.state.name(),
                   ctl_if.eq_kick.name(), state.name(), expected.name());
          shown++;
        end
      end
      if (ctl_if.eq_kick != KICK_NONE) kicks++;
      @(negedge clk);

      // Reference transition, window and decision at the end of the step
      in_state++;
      state_next = state;
      if (state != ACQ_TRACK && in_state >= cfg_if.cfg.dwell[state] &&
          (state != ACQ_CMA || sep_ok)) begin
        state_next = next_state(state, FMT_QPSK);
      end
      expected = KICK_NONE;
      if (state_next != state) begin
        count   = 0;
        sum_p   = 0;
        sum_q   = 0;
        sum_r   = 0;
        pending = -1;
        odd     = 0;
        sep_ok  = 0;
      end else begin
        if (pending >= 0 && k == pending + 3) begin
          longint product;
          bit     mixed;
          product = mean_p * mean_q;
          mixed   = 32 * (product - mean_r) > 7 * product;
          if (state == ACQ_CMA && mixed) begin
            expected = (odd != 0) ? KICK_CPLX : KICK_REAL;
            odd      = 1 - odd;
          end
          sep_ok  = !mixed;
          pending = -1;
        end
        sum_p += (k >= 4) ? step_p[k-4] : 0;
        sum_q += (k >= 4) ? step_q[k-4] : 0;
        sum_r += (k >= 4) ? step_r[k-4] : 0;
        if (count == SEP_LAST) begin
          mean_p  = sum_p >> (8 + $clog2(SYMBOLS));
          mean_q  = sum_q >> (8 + $clog2(SYMBOLS));
          mean_r  = sum_r >> (8 + $clog2(SYMBOLS));
          pending = k;
          count   = 0;
          sum_p   = 0;
          sum_q   = 0;
          sum_r   = 0;
        end else begin
          count++;
        end
      end
      if (state_next != state) in_state = 0;
      state = state_next;
    end
    @(posedge clk);
    #0.5;
    frm_if.step    = 1'b0;
    cpr_if.sb.live = 1'b0;
    stat_if.frame_lock = 1'b0;

    if (kicks != expected_kicks) run_failed++;
    if (run_failed == 0) passed++;
    else failed++;
    $display("%s: %0d kicks, expected %0d, %0d step errors", name, kicks, expected_kicks,
             run_failed);
  endtask

  // ===========================================================================
  // Test list
  // ===========================================================================
  initial begin
    void'($urandom(32'd4411));
    log_fd                 = $fopen("mon_log.txt", "w");
    regs_if.status_clear   = '0;
    regs_if.irq_mask       = '0;
    regs_if.count_clear    = 1'b0;
    regs_if.snap_done      = 1'b0;
    regs_if.load_done      = 1'b0;
    regs_if.snap_cancel    = 1'b0;
    regs_if.load_cancel    = 1'b0;
    regs_if.commit_done    = 1'b0;
    regs_if.form_step      = 1'b0;
    regs_if.start_seq      = '0;
    regs_if.start_cnt      = '0;
    stat_if.ted_clamp      = 1'b0;
    stat_if.eb_slip        = 1'b0;
    stat_if.eb_slip_syms   = '0;
    stat_if.shift_done     = 1'b0;
    stat_if.cent_shift     = 1'b0;
    stat_if.sing_event     = 1'b0;
    stat_if.foe_clamp      = 1'b0;
    stat_if.frame_hdr_seen = 1'b0;
    stat_if.frame_hdr_miss = 1'b0;
    stat_if.frame_loss     = 1'b0;
    stat_if.frame_cslip    = 1'b0;
    stat_if.fifo_drop      = 1'b0;
    err_if.step            = 1'b0;
    err_if.seq             = '0;

    for (int fmt = 0; fmt < 4; fmt++) begin
      run(fmt, 3, 7, 0, $sformatf("sequence_fmt%0d", fmt));
      run(fmt, 1000, 0, 20, $sformatf("frame_timeout_fmt%0d", fmt));
      // Only QPSK tests the frequency in ACQ_FRAME
      if (fmt == 0 || fmt == 3) run(fmt, 2, 1000, 30, $sformatf("frame_unsettled_fmt%0d", fmt));
    end

    // Frame lock lost in tracking restarts after the ACQ_FRAME timeout
    run_lapse(0, 12, 5, "lapse_qpsk");
    run_lapse(1, 1, 3, "lapse_16qam_one_step");
    run_lapse(2, 40, 20, "lapse_64qam");

    // Lock tests: converging error and pilot phase, then a timeout of each
    run_lock(1, 2, 20, 1000, 60, 40, 0, "lock_16qam");
    run_lock(2, 4, 30, 500, 120, 80, 0, "lock_64qam");
    run_lock(1, 3, 0, 1000, 1000, 40, 50, "rde_timeout");
    run_lock(2, 1, 200, 50, 10, 1000, 60, "foe_da_timeout");

    // Kicks at steps 260, 516, 772 and 1028 of a stay that stays mixed past
    // its dwell, none when separated. A link separated after the kick of step
    // 772 leaves ACQ_CMA at the next decision, after its dwell.
    run_sep(1, 1000, -1, 4, "sep_mixed");
    run_sep(0, 1000, -1, 0, "sep_separated");
    run_sep(2, 1000, -1, 0, "sep_power_ramp");
    run_sep(1, 259, -1, 4, "sep_mixed_short_dwell");
    run_sep(1, 520, -1, 4, "sep_mixed_dwell_520");
    run_sep(1, 1000, 780, 3, "sep_kick_late");
    run_sep(0, 100, -1, 0, "sep_separated_short_dwell");

    // A floor committed after an estimate closed waits for the next estimate
    for (int offset = 0; offset < SNR_LAT; offset++) begin
      run_snr_commit(offset, $sformatf("snr_commit_after_close_%0d", offset));
    end

    $fclose(log_fd);
    $display("TEST tb_mon: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mon failed");
    $finish;
  end

endmodule
