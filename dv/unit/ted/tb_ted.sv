// =============================================================================
// tb_ted.sv : dl_ted smoke test against a step-level model
// =============================================================================

module tb_ted;
  import dl_pkg::*;

  // ===========================================================================
  // Model constants, restated from the specification
  // ===========================================================================
  localparam int STEPS = 4000;
  localparam int FRAC = 24;
  localparam int CNT_LO = (4 * LANES) / 5 - 1;
  localparam int CNT_HI = LANES + 2;
  localparam longint S_MIN = 16609444;
  localparam longint S_MAX = 21053440;
  localparam int ERR_DELAY = 7;
  localparam int PRE_SHIFT = $clog2(LANES) + 2;
  localparam int GAIN_SHL = 15 - 2 * $clog2(LANES);

  logic clk = 1'b0;
  logic rst_n;
  logic valid;
  int   passed = 0;
  int   failed = 0;

  dl_itp_if itp ();
  dl_nco_if nco ();
  dl_form_if form ();
  dl_cfg_if cfg_if ();
  dl_ctl_if ctl ();
  dl_stat_if stat ();

  dl_ted u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .itp   (itp),
      .nco   (nco),
      .form  (form),
      .cfg_if(cfg_if),
      .ctl   (ctl),
      .stat  (stat)
  );

  always #5 clk = !clk;

  // Steps follow a registered valid with gaps, as at the top level
  always_ff @(posedge clk) begin
    if (!rst_n) itp.step <= 1'b0;
    else itp.step <= valid;
  end
  assign nco.step  = itp.step;
  assign form.step = itp.step;

  // ===========================================================================
  // Model state
  // ===========================================================================
  longint err_hist[$];
  bit     act_hist[$];
  smp_t   hist    [2] [2];
  longint prop_m, prop9_m, inc_m, integ_m, step_raw_m, step_m, magnitude_m, filter_m;
  bit magnitude_valid_m, clamp_m, high_m, low_m;
  int     hold_steps = 0;
  int     clear_steps = 0;
  longint step_pipe       [        4];
  longint residual_m;
  bit     next_on_m;
  int     step_index;
  int     count_m;
  bit     on_time_m;
  int     base_m          [ITP_LANES];
  int     mu_m            [ITP_LANES];
  int kp_m, ki_m, sps_m;
  bit freeze_m, run_m;
  cfg_t cfg_next;
  int   hit_step;
  bit   ctl_hit = 0;
  int   run_steps = 0;
  int   clamp_steps = 0;
  int   change = 0;
  int   next_change = STEPS / 4;
  int   count_min = 1000;
  int   count_max = 0;

  function automatic longint gardner(input int count, input bit on_time, input itp_blk_t data);
    longint sum;
    smp_t   ext [ITP_LANES+2];
    sum = 0;
    for (int p = 0; p < 2; p++) begin
      ext[0] = hist[p][0];
      ext[1] = hist[p][1];
      for (int m = 0; m < ITP_LANES; m++) ext[m+2] = data[p][m];
      for (int m = 0; m < count; m++) begin
        if ((m % 2 == 0) == on_time) begin
          sum += (longint'(ext[m].re) - longint'(ext[m+2].re)) * longint'(ext[m+1].re)
              + (longint'(ext[m].im) - longint'(ext[m+2].im)) * longint'(ext[m+1].im);
        end
      end
      hist[p][0] = ext[count];
      hist[p][1] = ext[count+1];
    end
    return sum;
  endfunction

  function automatic longint sat(input longint value, input int width);
    longint top;
    top = (longint'(1) << (width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  // One sample step of the model, in register order
  task automatic model_step(input int count, input bit on_time, input itp_blk_t data);
    longint err_in, step_new, raw_new, filter_new, prop_new, integ_new, magnitude_new;
    longint inc_new, prop9_new;
    bit act_in, clamp_new, magnitude_valid_new, high_new, low_new, hold;
    longint s_use, cand;
    step_index++;
    err_hist.push_back(gardner(count, on_time, data));
    act_hist.push_back(count != 0);
    err_in = 0;
    act_in = 0;
    if (err_hist.size() > ERR_DELAY) begin
      err_in = err_hist.pop_front();
      act_in = act_hist.pop_front();
    end

    // Loop filter registers
    prop_new = 0;
    inc_new  = 0;
    if (run_m && !freeze_m) begin
      prop_new = sat((err_in <<< GAIN_SHL) >>> kp_m, 26);
      inc_new  = (err_in <<< (GAIN_SHL + 8)) >>> ki_m;
    end else begin
      prop_new = 0;
    end
    magnitude_new = (err_in < 0 ? -err_in : err_in) >> PRE_SHIFT;
    if (magnitude_new > 65535) magnitude_new = 65535;
    magnitude_valid_new = act_in;
    hold = (high_m && inc_m > 0) || (low_m && inc_m < 0);
    if (!run_m) integ_new = 0;
    else if (hold) integ_new = integ_m;
    else integ_new = sat(integ_m + inc_m, 31);
    if (run_m && hold) hold_steps++;
    if (!run_m && integ_m != 0) clear_steps++;
    prop9_new = prop_m;
    raw_new = longint'(sps_m) * 512 + prop9_m + (integ_m >>> 8);
    filter_new = filter_m;
    if (magnitude_valid_m) filter_new = filter_m + ((magnitude_m - filter_m) >>> 4);
    step_new = step_raw_m < S_MIN ? S_MIN : (step_raw_m > S_MAX ? S_MAX : step_raw_m);
    high_new = step_raw_m > S_MAX;
    low_new = step_raw_m < S_MIN;
    clamp_new = high_new || low_new;

    // NCO uses the step three steps old
    s_use = step_pipe[1];
    if (step_index >= LAT_INGRESS) begin
      count_m = CNT_HI;
      for (int c = CNT_HI; c >= CNT_LO; c--) begin
        cand = residual_m + c * s_use - (longint'(LANES) << FRAC);
        if (cand >= 0) count_m = c;
      end
      for (int m = 0; m < ITP_LANES; m++) begin
        base_m[m] = (m < count_m) ? int'((residual_m + m * s_use) >> FRAC) : 0;
        mu_m[m]   = (m < count_m) ? int'(((residual_m + m * s_use) >> 14) & 1023) : 0;
      end
      residual_m = residual_m + count_m * s_use - (longint'(LANES) << FRAC);
      on_time_m  = next_on_m;
      next_on_m  = next_on_m ^ count_m[0];
    end

    step_pipe[2] = step_pipe[1];
    step_pipe[1] = step_pipe[0];
    step_pipe[0] = step_m;
    prop_m = prop_new;
    prop9_m = prop9_new;
    inc_m = inc_new;
    integ_m = integ_new;
    magnitude_m = magnitude_new;
    magnitude_valid_m = magnitude_valid_new;
    step_raw_m = raw_new;
    filter_m = filter_new;
    step_m = step_new;
    clamp_m = clamp_new;
    high_m = high_new;
    low_m = low_new;
  endtask

  task automatic check(input string what, input longint seen, input longint expected);
    if (seen == expected) passed++;
    else begin
      failed++;
      if (failed < 20)
        $display("FAIL step %0d %s: seen %0d expected %0d", step_index, what, seen, expected);
    end
  endtask

  // ===========================================================================
  // Impulse through the loop filter
  // ===========================================================================
  // One error E0 at step PULSE_STEP, every other step without interpolants.
  // Each loop register must move in its own step, and the NCO fields must
  // first change in step PULSE_STEP + 13.
  localparam int PULSE_STEP = 30;
  localparam longint UNITY = longint'(1) << FRAC;

  task automatic impulse_test();
    longint pulse_err, prop_0, inc_0, raw_0, step_0;
    int k;
    int t;

    pulse_err = (300 - (-300)) * 40;
    prop_0 = sat((pulse_err <<< GAIN_SHL) >>> 8, 26);
    inc_0 = (pulse_err <<< (GAIN_SHL + 8)) >>> 14;
    raw_0 = UNITY + prop_0 + (inc_0 >>> 8);
    step_0 = raw_0 > S_MAX ? S_MAX : raw_0;

    rst_n = 1'b0;
    valid = 1'b0;
    cfg_next = '0;
    cfg_next.sps = 16'h8000;
    cfg_next.ted_kp_shift = 5'd8;
    cfg_next.ted_ki_shift = 5'd14;
    cfg_if.cfg = cfg_next;
    cfg_if.smp_pend = 1'b0;
    ctl.ted_run = 1'b1;
    itp.count = '0;
    itp.on_time = 1'b1;
    itp.data = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    valid = 1'b1;

    k = 0;
    while (k < PULSE_STEP + 16) begin
      @(negedge clk);
      if (!itp.step) continue;
      k++;
      t = k - PULSE_STEP;
      itp.count = '0;
      itp.data = '0;
      if (t == 0) begin
        itp.count = CNT_W'(3);
        itp.on_time = 1'b1;
        itp.data[0][0].re = SMP_W'(300);
        itp.data[0][1].re = SMP_W'(40);
        itp.data[0][2].re = SMP_W'(-300);
      end
      @(posedge clk);
      #1;
      step_index = k;
      check("pulse prop", longint'(u_dut.u_loop.prop), t == 7 ? prop_0 : 0);
      check("pulse integ", longint'(u_dut.u_loop.integ), t >= 8 ? inc_0 : 0);
      if (t == 9) check("pulse raw", longint'(u_dut.u_loop.step_raw), raw_0);
      if (t == 10) check("pulse step", longint'(u_dut.u_loop.step_size), step_0);
      if (t <= 9) check("pulse step held", longint'(u_dut.u_loop.step_size), UNITY);
      if (k >= LAT_INGRESS + 2 && t <= 12) begin
        check("pulse nco count", longint'(nco.count), LANES);
        check("pulse nco mu", longint'(nco.mu[1]), 0);
      end
      if (t == 13) begin
        check("pulse nco base", longint'(nco.base[1]), step_0 >> FRAC);
        check("pulse nco mu", longint'(nco.mu[1]), (step_0 >> 14) & 1023);
      end
    end
    valid = 1'b0;
  endtask

  // ===========================================================================
  // Stimulus and checking
  // ===========================================================================
  initial begin
    int seed;
    seed = 7;
    void'($urandom(seed));
    rst_n = 1'b0;
    valid = 1'b0;
    itp.count = '0;
    itp.on_time = 1'b1;
    itp.data = '0;
    form.start_seq = '0;
    form.start_cnt = 2'd1;
    form.rel_seq = '0;
    form.rel_valid = 1'b0;
    cfg_next = '0;
    cfg_next.sps = 16'h8000;
    cfg_next.ted_kp_shift = 5'd12;
    cfg_next.ted_ki_shift = 5'd20;
    cfg_if.cfg = cfg_next;
    cfg_if.pend = 1'b0;
    cfg_if.smp_pend = 1'b0;
    cfg_if.target = '0;
    ctl.ted_run = 1'b1;
    ctl.agc_run = 1'b0;
    ctl.smp_pend = 1'b0;
    ctl.smp_target = '0;

    // Model reset values
    for (int p = 0; p < 2; p++) begin
      hist[p][0] = '0;
      hist[p][1] = '0;
    end
    prop_m = 0;
    prop9_m = 0;
    inc_m = 0;
    integ_m = 0;
    step_raw_m = longint'(1) << FRAC;
    step_m = longint'(1) << FRAC;
    magnitude_m = 0;
    magnitude_valid_m = 0;
    filter_m = 65535;
    clamp_m = 0;
    high_m = 0;
    low_m = 0;
    step_pipe = '{0, 0, 0, 0};
    residual_m = longint'(2) << FRAC;
    next_on_m = 1;
    on_time_m = 1;
    count_m = 0;
    for (int m = 0; m < ITP_LANES; m++) begin
      base_m[m] = 0;
      mu_m[m]   = 0;
    end
    step_index = 0;
    kp_m = 12;
    ki_m = 20;
    sps_m = 16'h8000;
    freeze_m = 0;
    run_m = 1;
    hit_step = 0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (step_index < STEPS) begin
      @(negedge clk);
      valid = ($urandom % 8) != 0;

      // Commit a new set every quarter: larger gains and lower sps, then
      // gains that drive the step into both clamps, then a freeze
      if (step_index == next_change && !cfg_if.smp_pend) begin
        change++;
        next_change += STEPS / 4;
        case (change)
          1: begin
            cfg_next.sps = 16'h7f00;
            cfg_next.ted_kp_shift = 5'd9;
            cfg_next.ted_ki_shift = 5'd16;
          end
          2: begin
            cfg_next.sps = 16'h8000;
            cfg_next.ted_kp_shift = 5'd2;
            cfg_next.ted_ki_shift = 5'd8;
          end
          default: cfg_next.ted_freeze = 1'b1;
        endcase
        cfg_if.cfg = cfg_next;
        cfg_if.smp_pend = 1'b1;
        cfg_if.target = form.start_seq + seq_t'(10);
      end

      // Stop and restart the loop at named blocks, the second time while the
      // gains hold the step at a limit
      if ((step_index == STEPS * 3 / 8 || step_index == STEPS * 7 / 16 ||
           step_index == STEPS * 5 / 8 || step_index == STEPS * 11 / 16) && !ctl.smp_pend) begin
        ctl.ted_run = !ctl.ted_run;
        ctl.smp_pend = 1'b1;
        ctl.smp_target = form.start_seq + seq_t'(10);
      end

      if (itp.step) begin
        // Model sees the same inputs the DUT samples at this edge
        model_step(int'(itp.count), itp.on_time, itp.data);
        if (ctl.smp_pend && seq_in(form.start_seq, form.start_cnt, ctl.smp_target)) begin
          run_m = ctl.ted_run;
          run_steps++;
          ctl_hit = 1;
        end
        if (cfg_if.smp_pend && seq_in(form.start_seq, form.start_cnt, cfg_if.target)) begin
          kp_m = int'(cfg_next.ted_kp_shift);
          ki_m = int'(cfg_next.ted_ki_shift);
          sps_m = int'(cfg_next.sps);
          freeze_m = cfg_next.ted_freeze;
          hit_step = -1;
        end
        @(posedge clk);
        #1;
        if (hit_step < 0) begin
          cfg_if.smp_pend = 1'b0;
          hit_step = 0;
        end
        if (ctl_hit) begin
          ctl.smp_pend = 1'b0;
          ctl_hit = 0;
        end
        check("count", longint'(nco.count), longint'(count_m));
        check("on_time", longint'(nco.on_time), longint'(on_time_m));
        for (int m = 0; m < ITP_LANES; m++) begin
          check("base", longint'(nco.base[m]), longint'(base_m[m]));
          check("mu", longint'(nco.mu[m]), longint'(mu_m[m]));
        end
        check("clamp", longint'(stat.ted_clamp), longint'(clamp_m));
        if (clamp_m) clamp_steps++;
        if (step_index >= LAT_INGRESS && count_m < count_min) count_min = count_m;
        if (count_m > count_max) count_max = count_m;
        check("lock", longint'(stat.ted_lock), (filter_m >> 4) > 255 ? 255 : (filter_m >> 4));
        check("nco lock", longint'(nco.lock), longint'(stat.ted_lock));

        // Next inputs: random interpolants, amplitude tuned to move S
        form.start_seq = form.start_seq + seq_t'(form.start_cnt);
        form.start_cnt = 2'($urandom % 3);
        itp.count = CNT_W'($urandom % (ITP_LANES + 1));
        itp.on_time = 1'($urandom);
        for (int p = 0; p < 2; p++) begin
          for (int m = 0; m < ITP_LANES; m++) begin
            itp.data[p][m].re = SMP_W'($urandom % 1024);
            itp.data[p][m].im = SMP_W'($urandom % 1024);
          end
        end
      end
    end

    check("run changes applied", longint'(run_steps), 4);
    check("integrator held at a limit", longint'(hold_steps > 0), 1);
    check("integrator cleared by a stop", longint'(clear_steps > 0), 1);
    impulse_test();

    $display("tb_ted: %0d clamped steps, %0d held, %0d cleared, count %0d to %0d", clamp_steps,
             hold_steps, clear_steps, count_min, count_max);
    $display("TEST tb_ted: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ted failed");
    $finish;
  end

endmodule
