// =============================================================================
// tb_ingress.sv : dl_ingress smoke test against a block-level model
// =============================================================================

module tb_ingress;
  import dl_pkg::*;

  // ===========================================================================
  // Model constants, restated from the specification
  // ===========================================================================
  localparam int BLOCKS = 2600;
  localparam int DC_DELAY = 24;
  localparam int DC_GROWTH_FIRST = 9 - $clog2(LANES);
  localparam int DC_GROWTH_CLEAR = 10;
  localparam int DC_GROWTH_MAX = 15;
  localparam int IQ_DELAY = 23;
  localparam int LANE_SHIFT = $clog2(LANES);
  localparam int AGC_DELAY = 9;
  localparam int SETTLE_SHIFT = 3 + $clog2(64 / LANES);
  localparam int MAX_J = BLOCKS * LANES;

  // Superframe of 64 + 12*16 symbols and the zones around its header
  localparam int PILOT_PERIOD = 16;
  localparam int PILOT_GROUPS = 12;
  localparam int FRAME_BLOCKS = (64 + PILOT_PERIOD * PILOT_GROUPS) / SYMBOLS;
  localparam int HEADER_BLOCKS = 64 / SYMBOLS;
  localparam int LEAD_BLOCKS = (12 + SYMBOLS - 1) / SYMBOLS;
  localparam int TRAIL_BLOCKS = (4 + SYMBOLS - 1) / SYMBOLS;
  localparam int ZONE_SPAN = LEAD_BLOCKS + HEADER_BLOCKS + TRAIL_BLOCKS + 2;
  localparam bit SHORT_FRAME = FRAME_BLOCKS > ZONE_SPAN && FRAME_BLOCKS < ZONE_SPAN + 64 / LANES;
  localparam int STEPS = BLOCKS + 40;

  // Fractional-delay taps, from the table formula of the specification
  int coef[16][8];

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  logic [IN_DATA_W-1:0] in_data;
  int passed = 0;
  int failed = 0;

  dl_smp_if smp ();
  dl_form_if form ();
  dl_cfg_if cfg_if ();
  dl_ctl_if ctl ();
  dl_stat_if stat ();

  dl_ingress u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_data (in_data),
      .out     (smp),
      .form    (form),
      .cfg_if  (cfg_if),
      .ctl     (ctl),
      .stat    (stat)
  );

  always #5 clk = !clk;

  always_ff @(posedge clk) begin
    if (!rst_n) smp.step <= 1'b0;
    else smp.step <= in_valid;
  end
  assign form.step = smp.step;

  // ===========================================================================
  // Model state
  // ===========================================================================
  typedef struct {
    bit dc_en;
    int dc_shift;
    bit iq_en;
    bit iq_freeze;
    bit iq_override;
    int iq_shift;
    int iq_gain[2];
    int iq_phase[2];
    int skew;
    bit agc_run;
    bit agc_freeze;
    int agc_target;
    int agc_shift;
    bit mark;
  } set_t;

  set_t   set_now;
  set_t   set_of             [BLOCKS];
  int     raw                [BLOCKS] [2] [LANES] [2];
  int     dc_mean            [     2] [2];
  int     dc_growth;
  int     dc_count;
  int     dc_growth_seen = 0;
  int     dc_restarts = 0;
  int     dc_kept_lsb = 0;
  int     raw_sum            [BLOCKS] [2] [    2];
  int     acc_g              [     2];
  int     acc_p              [     2];
  longint err_g              [BLOCKS] [2];
  longint err_p              [BLOCKS] [2];
  int     expect_out         [BLOCKS] [2] [LANES] [2];
  int     gain_used          [BLOCKS];
  int     gain_after         [BLOCKS];
  int     settle_after       [BLOCKS];
  int     iq_gain_after      [BLOCKS] [2];
  int     iq_phase_after     [BLOCKS] [2];
  longint gain_acc;
  int     settle_count;
  int     power_of           [BLOCKS];
  int     settled_blocks = 0;
  int     power_filt = 0;

  function automatic int sat(input longint value, input int width);
    longint top;
    top = (longint'(1) << (width - 1)) - 1;
    if (value > top) return int'(top);
    if (value < -top - 1) return int'(-top - 1);
    return int'(value);
  endfunction

  function automatic real sinc(input real t);
    if (t == 0.0) return 1.0;
    return $sin(3.14159265358979 * t) / (3.14159265358979 * t);
  endfunction

  task automatic make_taps();
    real g[8];
    real total;
    real t;
    for (int f = 0; f < 16; f++) begin
      total = 0.0;
      for (int k = 0; k < 8; k++) begin
        t = real'(k) - 3.0 - real'(f) / 16.0;
        g[k] = sinc(t) * $cos(3.14159265358979 * t / 8.0) ** 2;
        total += g[k];
      end
      for (int k = 0; k < 8; k++) coef[f][k] = int'($floor(1024.0 * g[k] / total + 0.5));
    end
  endtask

  // Per-rail streams
  int v_rail[2][2][MAX_J];
  int u_rail[2][2][MAX_J];

  task automatic model_block(input int n);
    set_t s;
    int x, y[2][LANES][2], q1, q2, i_val, phi, gam, corr[2][LANES][2];
    int clipped, mag, shift_int, shift_frac, lag, j, w;
    int out_val;
    longint sum, power_sum, err;
    s = set_of[n];

    // DC: one mean per polarization and rail, the update of block n-24 lands
    // first unless a write of that block lay in a zone. The first lattice
    // restarts the growth shift ahead of that update and keeps the mean, or
    // clears it on a superframe whose zones leave fewer than 64 samples.
    if (n >= DC_DELAY && dc_restart(n - DC_DELAY)) begin
      dc_restarts++;
      dc_count = 0;
      if (SHORT_FRAME) begin
        dc_growth = DC_GROWTH_CLEAR;
        for (int p = 0; p < 2; p++) for (int r = 0; r < 2; r++) dc_mean[p][r] = 0;
      end else begin
        dc_growth = DC_GROWTH_FIRST;
        for (int p = 0; p < 2; p++)
        for (int r = 0; r < 2; r++) begin
          int size;
          size = (dc_mean[p][r] < 0 ? -dc_mean[p][r] : dc_mean[p][r]) >>> 16;
          if (size > dc_kept_lsb) dc_kept_lsb = size;
        end
      end
    end
    if (n >= DC_DELAY && zone_skip(n - DC_DELAY)) begin
      dc_skipped_blocks++;
    end else if (n >= DC_DELAY) begin
      set_t old;
      int   leak;
      old  = set_of[n-DC_DELAY];
      leak = (dc_growth < old.dc_shift) ? dc_growth : old.dc_shift;
      for (int p = 0; p < 2; p++)
      for (int r = 0; r < 2; r++)
      dc_mean[p][r] = dc_mean[p][r] - (dc_mean[p][r] >>> leak)
              + ((65536 * raw_sum[n-DC_DELAY][p][r]) >>> (leak + LANE_SHIFT));
      if (dc_growth < DC_GROWTH_MAX) begin
        dc_count++;
        if (dc_count == (1 << dc_growth)) begin
          dc_growth++;
          dc_count = 0;
        end
      end
      if (dc_growth > dc_growth_seen && dc_growth < DC_GROWTH_MAX) dc_growth_seen = dc_growth;
    end
    for (int p = 0; p < 2; p++)
      for (int r = 0; r < 2; r++) begin
        raw_sum[n][p][r] = 0;
        for (int l = 0; l < LANES; l++) begin
          x = raw[n][p][l][r];
          raw_sum[n][p][r] += x;
          y[p][l][r] = s.dc_en ? ((65536 * x - dc_mean[p][r] + 8192) >>> 14) : 4 * x;
        end
      end

    // IQ: the update of block n-10 lands first, one estimate per polarization
    if (n >= IQ_DELAY) begin
      set_t old;
      old = set_of[n-IQ_DELAY];
      for (int p = 0; p < 2; p++) begin
        if (old.iq_en && old.iq_override) begin
          acc_g[p] = old.iq_gain[p] * 16384;
          acc_p[p] = old.iq_phase[p] * 16384;
        end else if (old.iq_en && !old.iq_freeze && zone_skip(n - IQ_DELAY)) begin
          if (p == 0) skipped_blocks++;
        end else if (old.iq_en && !old.iq_freeze) begin
          acc_g[p] = sat(
              longint'(acc_g[p]) + ((err_g[n-IQ_DELAY][p] <<< 8) >>> (old.iq_shift + LANE_SHIFT)),
              24
          );
          acc_p[p] = sat(
              longint'(acc_p[p]) + ((err_p[n-IQ_DELAY][p] <<< 8) >>> (old.iq_shift + LANE_SHIFT)),
              24
          );
        end
      end
    end
    for (int p = 0; p < 2; p++) begin
      err_g[n][p] = 0;
      err_p[n][p] = 0;
    end
    for (int p = 0; p < 2; p++)
      for (int l = 0; l < LANES; l++) begin
        if (!s.iq_en) begin
          phi = 0;
          gam = 0;
        end else if (s.iq_override) begin
          phi = s.iq_phase[p];
          gam = s.iq_gain[p];
        end else begin
          phi = acc_p[p] >>> 14;
          gam = acc_g[p] >>> 14;
        end
        i_val = y[p][l][0];
        q1 = sat(y[p][l][1] - ((phi * i_val + 256) >>> 9), 11);
        q2 = sat(((512 + gam) * q1 + 256) >>> 9, 11);
        corr[p][l][0] = i_val;
        corr[p][l][1] = q2;
        err_g[n][p] += longint'(i_val * i_val - q2 * q2);
        err_p[n][p] += longint'(i_val * q2);
      end
    for (int p = 0; p < 2; p++) begin
      iq_gain_after[n][p]  = acc_g[p] >>> 14;
      iq_phase_after[n][p] = acc_p[p] >>> 14;
    end

    // Skew
    clipped = s.skew > 128 ? 128 : (s.skew < -128 ? -128 : s.skew);
    mag = clipped < 0 ? -clipped : clipped;
    shift_int = mag >> 4;
    shift_frac = mag & 15;
    lag = clipped < 0 ? 0 : 1;
    for (int p = 0; p < 2; p++)
      for (int r = 0; r < 2; r++)
        for (int l = 0; l < LANES; l++) v_rail[p][r][n*LANES+l] = corr[p][l][r];
    for (int p = 0; p < 2; p++)
      for (int r = 0; r < 2; r++)
        for (int l = 0; l < LANES; l++) begin
          j = n * LANES + l;
          if (p == lag) u_rail[p][r][j] = (j - shift_int < 0) ? 0 : v_rail[p][r][j-shift_int];
          else u_rail[p][r][j] = v_rail[p][r][j];
        end

    // AGC: the update of block n-9 lands first
    if (n >= AGC_DELAY) begin
      set_t old;
      int   power_old;
      old = set_of[n-AGC_DELAY];
      power_old = power_of[n-AGC_DELAY];
      if (old.agc_run && !old.agc_freeze) begin
        err = longint'(old.agc_target) - longint'(power_old);
        gain_acc = gain_acc + ((err <<< 6) >>> old.agc_shift);
        if (gain_acc < 0) gain_acc = 0;
        if (gain_acc > 16777215) gain_acc = 16777215;
      end
      power_filt = power_filt + ((power_old - power_filt) >>> SETTLE_SHIFT);
      if (power_filt >= old.agc_target - (old.agc_target >> 3)
          && power_filt <= old.agc_target + (old.agc_target >> 3)) begin
        if (settle_count < 16) settle_count++;
      end else begin
        settle_count = 0;
      end
      gain_after[n-AGC_DELAY] = int'(gain_acc >> 12);
      if (settle_count == 16) settled_blocks++;
      settle_after[n-AGC_DELAY] = settle_count;
    end
    gain_used[n] = int'(gain_acc >> 12);
    if ($test$plusargs("trace") && n % 20 == 0 && n >= AGC_DELAY)
      $display(
          "trace block %0d gain %0d power %0d run %0d",
          n,
          gain_used[n],
          power_of[n-AGC_DELAY],
          set_of[n-AGC_DELAY].agc_run
      );

    power_sum = 0;
    for (int p = 0; p < 2; p++)
      for (int l = 0; l < LANES; l++)
        for (int r = 0; r < 2; r++) begin
          j = n * LANES + l;
          if (p == lag) begin
            sum = 0;
            for (int k = 0; k < 8; k++) begin
              sum += longint'(coef[shift_frac][k]) * longint'((j - k < 0) ? 0 : u_rail[p][r][j-k]);
            end
            w = sat((sum + 512) >>> 10, 11);
          end else begin
            w = (j - 3 < 0) ? 0 : u_rail[p][r][j-3];
          end
          out_val = sat((longint'(w) * gain_used[n] + 128) >>> 8, 10);
          expect_out[n][p][l][r] = out_val;
          power_sum += longint'(out_val) * longint'(out_val);
        end
    power_of[n] = int'(power_sum >> $clog2(2 * LANES));
  endtask

  task automatic check(input string what, input int block, input longint seen,
                       input longint expected);
    if (seen == expected) passed++;
    else begin
      failed++;
      if (failed < 20)
        $display("FAIL block %0d %s: seen %0d expected %0d", block, what, seen, expected);
    end
  endtask

  function automatic cfg_t to_cfg(input set_t s);
    cfg_t c;
    c = '0;
    c.dc_en = s.dc_en;
    c.dc_shift = 4'(s.dc_shift);
    c.iq_en = s.iq_en;
    c.iq_freeze = s.iq_freeze;
    c.iq_override = s.iq_override;
    c.iq_shift = 4'(s.iq_shift);
    for (int p = 0; p < 2; p++) begin
      c.iq_gain[p]  = 10'(s.iq_gain[p]);
      c.iq_phase[p] = 10'(s.iq_phase[p]);
    end
    c.skew = 9'(s.skew);
    c.agc_freeze = s.agc_freeze;
    c.agc_target = 16'(s.agc_target);
    c.agc_shift = 4'(s.agc_shift);
    c.sps = 16'h8000;
    c.pilot_period = 8'(PILOT_PERIOD);
    c.pilot_groups = 8'(PILOT_GROUPS);
    return c;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int     block_in;
  int     step_index;
  int     dc_off                [       2] [LANES] [2];
  set_t   set_pending;
  bit     cfg_armed;
  bit     ctl_armed;
  bit     run_pending;
  int     phase;
  int     seen_block;
  int     dut_gain              [BLOCKS+2];
  bit     dut_settled           [BLOCKS+2];
  int     dut_iq_gain           [BLOCKS+2] [    2];
  int     dut_iq_phase          [BLOCKS+2] [    2];

  // ===========================================================================
  // Superframe zones, from the positions of the gearbox blocks
  // ===========================================================================
  // Each lock names an anchor; its lattice starts at the first superframe
  // start at least LEAD_K blocks past the confirming block and replaces the
  // lattice before it.
  seq_t   form_seq              [   STEPS];
  int     form_cnt              [   STEPS];
  bit     lattice_on;
  longint lattice_start;
  longint pending_start;
  bit     pending;
  bit     zone_of_step          [   STEPS];
  bit     first_of_step         [   STEPS];
  int     skipped_blocks = 0;
  int     dc_skipped_blocks = 0;

  function automatic longint first_start(input longint anchor);
    longint start;
    start = anchor;
    while (start < anchor + HEADER_BLOCKS - 1 + LEAD_K) start += FRAME_BLOCKS;
    return start;
  endfunction

  // Position in the superframe of block q, 0 at a superframe start
  function automatic int position(input longint q);
    return int'(((q - lattice_start) % FRAME_BLOCKS + FRAME_BLOCKS) % FRAME_BLOCKS);
  endfunction

  function automatic bit near_known(input longint q);
    int pos;
    pos = position(q);
    return pos >= FRAME_BLOCKS - LEAD_BLOCKS || pos < HEADER_BLOCKS + TRAIL_BLOCKS;
  endfunction

  // Step t shows the write of step t-1; the blocks around its first block count
  task automatic zone_step(input int t);
    longint first;
    first = longint'(form_seq[t]);
    first_of_step[t] = 0;
    if (pending && first <= pending_start && pending_start < first + form_cnt[t]) begin
      first_of_step[t] = !lattice_on;
      lattice_on    = 1;
      lattice_start = pending_start;
      pending       = 0;
    end
    zone_of_step[t] = lattice_on &&
        (near_known(first - 1) || near_known(first) || near_known(first + 1));
  endtask

  // Block n leaves the input register in step n+1 and its writes are shown
  // in steps n+23 and n+24
  function automatic bit zone_skip(input int n);
    return zone_of_step[n+23] || zone_of_step[n+24];
  endfunction

  // The first lattice after reset restarts the DC growth shift at the update
  // of the block whose writes are first shown in the step of the lattice start
  function automatic bit dc_restart(input int n);
    return first_of_step[n+23];
  endfunction

  task automatic make_block(input int n);
    real theta;
    int i_val, q_val;
    for (int p = 0; p < 2; p++)
      for (int l = 0; l < LANES; l++) begin
        theta = 6.2831853 * real'($urandom % 1024) / 1024.0;
        i_val = int'($floor(40.0 * $cos(theta) + 0.5)) + dc_off[p][l][0] + int'($urandom % 5) - 2;
        q_val = int'($floor(30.0 * $sin(theta + 0.25) + 0.5)) + dc_off[p][l][1] +
            int'($urandom % 5) - 2;
        raw[n][p][l][0] = sat(i_val, 8);
        raw[n][p][l][1] = sat(q_val, 8);
        in_data[32*l+16*p+:8] = 8'(raw[n][p][l][0]);
        in_data[32*l+16*p+8+:8] = 8'(raw[n][p][l][1]);
      end
  endtask

  initial begin
    int seed;
    seed = 11;
    void'($urandom(seed));
    make_taps();
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    form.start_seq = '0;
    stat.sf_valid = 1'b0;
    stat.sf_seq = '0;
    lattice_on = 0;
    pending = 0;
    form.start_cnt = 2'd1;
    form.rel_seq = '0;
    form.rel_valid = 1'b0;
    for (int p = 0; p < 2; p++)
    for (int l = 0; l < LANES; l++)
    for (int r = 0; r < 2; r++) begin
      dc_off[p][l][r] = int'($urandom % 21) - 10;
      dc_mean[p][r]   = 0;
    end
    dc_growth = DC_GROWTH_MAX;
    dc_count  = 0;
    for (int p = 0; p < 2; p++) begin
      acc_g[p] = 0;
      acc_p[p] = 0;
    end
    gain_acc = longint'(1) << 20;
    settle_count = 0;

    set_now = '{
        dc_en: 1,
        dc_shift: 4,
        iq_en: 1,
        iq_freeze: 0,
        iq_override: 0,
        iq_shift: 6,
        iq_gain: '{0, 0},
        iq_phase: '{0, 0},
        skew: 37,
        agc_run: 0,
        agc_freeze: 0,
        agc_target: 9000,
        agc_shift: 6,
        mark: 0
    };
    cfg_if.cfg = to_cfg(set_now);
    cfg_if.pend = 1'b0;
    cfg_if.smp_pend = 1'b0;
    cfg_if.target = '0;
    ctl.agc_run = 1'b0;
    ctl.ted_run = 1'b0;
    ctl.smp_pend = 1'b0;
    ctl.smp_target = '0;
    cfg_armed = 0;
    ctl_armed = 0;
    phase = 0;
    block_in = 0;
    step_index = 0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    while (step_index < BLOCKS) begin
      @(negedge clk);

      // Offer the next block with gaps
      in_valid = (block_in < BLOCKS) && (($urandom % 6) != 0);
      if (in_valid) begin
        make_block(block_in);
        block_in++;
      end

      // Frame lock, loss and lock again at another position
      if (block_in == 200 && !stat.sf_valid && !pending && !lattice_on) begin
        stat.sf_valid = 1'b1;
        stat.sf_seq = form.start_seq - seq_t'(21);
        pending_start = first_start(longint'(stat.sf_seq));
        pending = 1;
      end
      if (block_in == 700 && stat.sf_valid) stat.sf_valid = 1'b0;
      if (block_in == 705 && !stat.sf_valid) begin
        stat.sf_valid = 1'b1;
        stat.sf_seq = form.start_seq - seq_t'(37);
        pending_start = first_start(longint'(stat.sf_seq));
        pending = 1;
      end

      // Named-block changes: run the AGC, then three new sets
      if (!ctl_armed && !cfg_armed && phase < 4 && block_in > 300 + 700 * phase) begin
        phase++;
        if (phase == 1) begin
          ctl.agc_run = 1'b1;
          ctl.smp_pend = 1'b1;
          ctl.smp_target = form.start_seq + seq_t'(6);
          ctl_armed = 1;
        end else begin
          set_pending = set_now;
          if (phase == 2) begin
            set_pending.skew = -100;
            set_pending.iq_override = 1;
            set_pending.iq_gain = '{25, -17};
            set_pending.iq_phase = '{-40, 12};
            set_pending.dc_shift = 2;
            set_pending.agc_target = 14000;
          end else if (phase == 3) begin
            set_pending.skew = 200;
            set_pending.iq_override = 0;
            set_pending.iq_freeze = 1;
            set_pending.agc_freeze = 1;
            set_pending.dc_en = 0;
          end else begin
            // Held gain below a target with the top bit set, so the
            // tolerance window is checked over the full target range, and
            // the longest DC leak of the square formats in tracking
            set_pending.agc_target = 40000;
            set_pending.dc_en = 1;
            set_pending.dc_shift = 14;
          end
          cfg_if.cfg = to_cfg(set_pending);
          cfg_if.smp_pend = 1'b1;
          cfg_if.target = form.start_seq + seq_t'(5);
          cfg_armed = 1;
        end
      end

      if (smp.step) begin
        // Block step_index leaves the input register in this step
        set_t s;
        s = set_now;
        set_now.mark = 0;
        if (step_index < BLOCKS) set_of[step_index] = s;
        step_index++;
        form_seq[step_index] = form.start_seq;
        form_cnt[step_index] = int'(form.start_cnt);
        zone_step(step_index);
        if (ctl_armed && seq_in(form.start_seq, form.start_cnt, ctl.smp_target)) begin
          set_now.agc_run = ctl.agc_run;
          ctl_armed = 0;
        end
        if (cfg_armed && seq_in(form.start_seq, form.start_cnt, cfg_if.target)) begin
          set_pending.agc_run = set_now.agc_run;
          set_now = set_pending;
          set_now.mark = 1;
          cfg_armed = 0;
        end
        @(posedge clk);
        #1;
        if (!ctl_armed) ctl.smp_pend = 1'b0;
        if (!cfg_armed) cfg_if.smp_pend = 1'b0;
        form.start_seq = form.start_seq + seq_t'(form.start_cnt);
        form.start_cnt = 2'($urandom % 3);

        // After step i the output holds block i-14
        seen_block = step_index - LAT_INGRESS;

        // Zero blocks ahead of block 0 carry no data, gain or mark
        if (seen_block < 0) begin
          check("zero data", seen_block, longint'(smp.data != '0), 0);
          check("zero gain", seen_block, longint'(smp.agc_gain), 0);
          check("zero mark", seen_block, longint'(smp.cfg_mark), 0);
        end

        if (seen_block >= 0 && seen_block < BLOCKS) begin
          model_block(seen_block);
          for (int p = 0; p < 2; p++)
          for (int l = 0; l < LANES; l++) begin
            check("re", seen_block, longint'(smp.data[p][l].re),
                  longint'(expect_out[seen_block][p][l][0]));
            check("im", seen_block, longint'(smp.data[p][l].im),
                  longint'(expect_out[seen_block][p][l][1]));
          end
          check("gain", seen_block, longint'(smp.agc_gain), longint'(gain_used[seen_block]));
          check("mark", seen_block, longint'(smp.cfg_mark), longint'(set_of[seen_block].mark));
        end
        // The gain seen after step i holds the updates of blocks up to i-19
        if (step_index < BLOCKS + 2) begin
          dut_gain[step_index]    = int'(stat.agc_gain);
          dut_settled[step_index] = stat.agc_settled;
        end
        if (seen_block >= AGC_DELAY && seen_block < BLOCKS) begin
          check("stat gain", seen_block - AGC_DELAY, longint'(dut_gain[seen_block+10]),
                longint'(gain_after[seen_block-AGC_DELAY]));
          check("settled", seen_block - AGC_DELAY, longint'(dut_settled[seen_block+10]),
                longint'(settle_after[seen_block-AGC_DELAY] == 16));
        end
        // Estimates seen after step i are those the model applies at block i-2
        if (step_index < BLOCKS + 2) begin
          for (int p = 0; p < 2; p++) begin
            dut_iq_gain[step_index][p]  = int'($signed(stat.iq_gain_est[p]));
            dut_iq_phase[step_index][p] = int'($signed(stat.iq_phase_est[p]));
          end
        end
        if (seen_block >= 0 && seen_block < BLOCKS && seen_block + 2 >= 1) begin
          for (int p = 0; p < 2; p++) begin
            check("iq gain", seen_block, longint'(dut_iq_gain[seen_block+2][p]),
                  longint'(iq_gain_after[seen_block][p]));
            check("iq phase", seen_block, longint'(dut_iq_phase[seen_block+2][p]),
                  longint'(iq_phase_after[seen_block][p]));
          end
        end
      end
    end

    $display("tb_ingress: final gain %0d, %0d settled blocks, power %0d %0d %0d", stat.agc_gain,
             settled_blocks, power_of[1000], power_of[1600], power_of[2500]);
    $display("tb_ingress: IQ estimates X at block 1000: gain %0d phase %0d", dut_iq_gain[1000][0],
             dut_iq_phase[1000][0]);
    if ($test$plusargs("trace")) begin
      for (int b = 100; b <= 1000; b += 100) begin
        $display("trace iq %0d: %0d %0d / %0d %0d", b, dut_iq_gain[b][0], dut_iq_phase[b][0],
                 dut_iq_gain[b][1], dut_iq_phase[b][1]);
      end
    end
    check("settled seen", BLOCKS, longint'(settled_blocks > 0), 1);
    $display("tb_ingress: %0d blind IQ updates left out near known symbols", skipped_blocks);
    check("zone skips seen", BLOCKS, longint'(skipped_blocks > 100), 1);
    $display("tb_ingress: %0d DC updates left out near known symbols", dc_skipped_blocks);
    check("DC zone skips seen", BLOCKS, longint'(dc_skipped_blocks > 100), 1);
    $display("tb_ingress: %0d DC restarts, growth shift reached %0d, largest kept mean %0d LSB",
             dc_restarts, dc_growth_seen, dc_kept_lsb);
    check("one DC restart at the first lattice", BLOCKS, longint'(dc_restarts), 1);
    check("DC mean kept at the restart away from zero", BLOCKS,
          longint'(SHORT_FRAME || dc_kept_lsb >= 1), 1);
    check("DC growth shift past its first value", BLOCKS,
          longint'(dc_growth_seen > DC_GROWTH_FIRST), 1);
    $display("TEST tb_ingress: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ingress failed");
    $finish;
  end

endmodule
