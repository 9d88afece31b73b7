// =============================================================================
// tb_interp.sv : dl_interp unit testbench with a bit-true model
// =============================================================================

module tb_interp;
  import dl_pkg::*;

  // ===========================================================================
  // Sizes and test plan
  // ===========================================================================
  localparam int L = LANES;
  localparam int S = SYMBOLS;
  localparam int DEPTH = 4 * S;
  localparam int HIST = 5;
  localparam int ITP_DELAY = 6;
  localparam int WRITE_DELAY = ITP_DELAY + 1;
  localparam int LATENCY = 9;
  localparam int SEED = 32'h1d2a_0b17;
  localparam int PHASE_CYCLES = 10000;

  localparam int STEP_MIN = 1014;
  localparam int STEP_MAX = 1285;
  localparam int STEP_DENSE = (L <= 8) ? 906 : 1024 - 1024 / (L + 1) - 1;
  localparam int STEP_UNITY = 1024;

  typedef enum int {
    PH_NORMAL,
    PH_BURSTY,
    PH_LONG,
    PH_UNITY,
    PH_DENSE,
    PH_GAP_SLIP,
    PH_RESET
  } phase_e;

  typedef smp_t [1:0][1:0] symbol_t;

  phase_e phase_order[] = '{
      PH_NORMAL,
      PH_UNITY,
      PH_BURSTY,
      PH_DENSE,
      PH_NORMAL,
      PH_LONG,
      PH_GAP_SLIP,
      PH_RESET,
      PH_UNITY,
      PH_BURSTY,
      PH_DENSE,
      PH_NORMAL
  };


  // ===========================================================================
  // Clock, reset and links
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;
  logic step_q;
  logic rel_q;
  logic rel_next;

  always #1 clk = ~clk;

  dl_smp_if smp ();
  dl_nco_if nco ();
  dl_itp_if itp ();
  dl_blk_if blk ();
  dl_form_if form ();
  dl_shift_if shift_frame ();
  dl_shift_if shift_eq ();
  dl_cfg_if cfg ();
  dl_stat_if stat ();

  assign smp.step     = step_q;
  assign nco.step     = step_q;
  assign itp.step     = step_q;
  assign form.step    = step_q;
  assign blk.step     = rel_q;

  assign cfg.cfg      = '0;
  assign cfg.pend     = 1'b0;
  assign cfg.smp_pend = 1'b0;
  assign cfg.target   = '0;

  dl_interp dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in         (smp),
      .nco        (nco),
      .itp        (itp),
      .out        (blk),
      .rel_next   (rel_next),
      .shift_frame(shift_frame),
      .shift_eq   (shift_eq),
      .form       (form),
      .cfg_if     (cfg),
      .stat       (stat)
  );

  // Symbol step as the top makes it
  always_ff @(posedge clk) begin
    if (!rst_n) rel_q <= 1'b0;
    else rel_q <= rel_next;
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  typedef enum int {
    T_ITP,
    T_REL_NEXT,
    T_OUT_DATA,
    T_OUT_SB,
    T_FORM,
    T_STAT,
    T_HANDSHAKE,
    T_STREAM,
    T_LATENCY,
    T_COVER_FULL_COUNT,
    T_COVER_SLIP,
    T_COVER_SHIFT,
    T_COVER_DROP_WAIT,
    T_COVER_TWO_STARTS,
    T_COVER_CONFLICT,
    T_COVER_SLIP_EDGE,
    T_COVER_REJECT,
    T_COVER_MARK,
    T_COVER_RESET,
    T_NUM
  } test_e;

  int    errors  [T_NUM];
  int    checks  [T_NUM];
  string names   [T_NUM];
  int    cover_count[T_NUM];

  initial begin
    names[T_ITP]              = "interpolant values";
    names[T_REL_NEXT]         = "release decision";
    names[T_OUT_DATA]         = "released block data";
    names[T_OUT_SB]           = "released block sideband";
    names[T_FORM]             = "formation interface";
    names[T_STAT]             = "status pulses";
    names[T_HANDSHAKE]        = "shift handshake";
    names[T_STREAM]           = "no symbol lost or duplicated";
    names[T_LATENCY]          = "latency at 2.0 sps";
    names[T_COVER_FULL_COUNT] = "steps with LANES+2 interpolants";
    names[T_COVER_SLIP]       = "overflow slips";
    names[T_COVER_SHIFT]      = "executed drops and repeats";
    names[T_COVER_DROP_WAIT]  = "drop of the last symbol of a step";
    names[T_COVER_TWO_STARTS] = "two block starts in one step";
    names[T_COVER_CONFLICT]   = "equalizer request losing a conflict";
    names[T_COVER_SLIP_EDGE]  = "slip ends on a block boundary";
    names[T_COVER_REJECT]     = "rejected requests";
    names[T_COVER_MARK]       = "settings mark";
    names[T_COVER_RESET]      = "reset in traffic";
    for (int t = 0; t < T_NUM; t++) begin
      errors[t] = 0;
      checks[t] = 0;
      cover_count[t] = 0;
    end
  end

  function automatic void check(input test_e test, input logic ok, input string what);
    checks[test]++;
    if (!ok) begin
      errors[test]++;
      if (errors[test] <= 5) $display("%0t ERROR %s: %s", $time, names[test], what);
    end
  endfunction

  // ===========================================================================
  // Stimulus: gaps, input samples and timing NCO
  // ===========================================================================
  phase_e phase;
  phase_e last_phase;
  int     burst_left;
  logic   burst_on;
  int     step_size;
  longint instant;
  longint strobe;
  int     block_in;

  function automatic int cycle();
    return int'($time / 2);
  endfunction

  function automatic logic next_valid();
    unique case (phase)
      PH_NORMAL: return ($urandom_range(99) < 80);
      PH_BURSTY, PH_GAP_SLIP: begin
        if (burst_left == 0) begin
          burst_on = !burst_on;
          if (phase == PH_GAP_SLIP)
            burst_left = burst_on ? $urandom_range(60, 30) : $urandom_range(4, 1);
          else burst_left = $urandom_range(24, 1);
        end
        burst_left--;
        return burst_on;
      end
      PH_LONG: begin
        if (burst_left > 0) begin
          burst_left--;
          return 1'b0;
        end
        if ($urandom_range(999) < 4) burst_left = $urandom_range(300, 100);
        return ($urandom_range(99) < 95);
      end
      PH_UNITY: begin
        if (burst_left > 0) begin
          burst_left--;
          return 1'b0;
        end
        return 1'b1;
      end
      default:   return 1'b1;
    endcase
  endfunction

  function automatic smp_t random_sample();
    smp_t sample;
    int   kind;
    kind = $urandom_range(9);
    if (kind == 0) begin
      sample.re = $urandom_range(1) ? 10'sd511 : -10'sd512;
      sample.im = $urandom_range(1) ? 10'sd511 : -10'sd512;
    end else begin
      sample.re = SMP_W'($urandom);
      sample.im = SMP_W'($urandom);
    end
    return sample;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      step_q       <= 1'b0;
      nco.count    <= '0;
      nco.on_time  <= 1'b0;
      nco.base     <= '0;
      nco.mu       <= '0;
      nco.lock     <= '0;
      smp.cfg_mark <= 1'b0;
      smp.agc_gain <= '0;
      instant    = longint'($urandom_range(2047)) - 2048;
      strobe     = longint'($urandom_range(1));
      block_in   = 0;
      burst_left = 0;
      burst_on   = 1'b0;
      step_size  = STEP_UNITY;
      last_phase = phase;
    end else begin
      logic valid;
      // Drain the buffer before a gap-free phase so its latency is the nominal one
      if (phase != last_phase) burst_left = (phase == PH_UNITY) ? 24 : 0;
      last_phase = phase;
      valid = next_valid();
      step_q <= valid;
      if (valid) begin
        int                                   count;
        longint                               first;
        logic     [ITP_LANES-1:0][BASE_W-1:0] base;
        logic     [ITP_LANES-1:0][  MU_W-1:0] mu;
        smp_blk_t                             data;

        if (phase == PH_DENSE || phase == PH_GAP_SLIP) step_size = STEP_DENSE;
        else if (phase == PH_UNITY) step_size = STEP_UNITY;
        else begin
          step_size += int'($urandom_range(40)) - 20;
          if (step_size < STEP_MIN) step_size = STEP_MIN;
          if (step_size > STEP_MAX) step_size = STEP_MAX;
        end

        first = longint'(block_in) * L - 2;
        count = 0;
        base  = '0;
        mu    = '0;
        while ((instant >>> 10) <= first + L - 1) begin
          base[count] = BASE_W'((instant >>> 10) - first);
          mu[count]   = MU_W'(instant & 1023);
          if (count == 0) nco.on_time <= (strobe % 2 == 0);
          count++;
          strobe++;
          instant += step_size;
        end
        if (count == 0) nco.on_time <= 1'b0;
        nco.count <= CNT_W'(count);
        nco.base  <= base;
        nco.mu    <= mu;
        nco.lock  <= LOCK_W'($urandom);

        for (int pol = 0; pol < 2; pol++) begin
          for (int lane = 0; lane < L; lane++) data[pol][lane] = random_sample();
        end
        smp.data     <= data;
        smp.agc_gain <= GAIN_W'($urandom);
        smp.cfg_mark <= ($urandom_range(199) == 0);
        block_in++;
      end
    end
  end

  // ===========================================================================
  // Shift requesters
  // ===========================================================================
  int   frame_wait;
  int   eq_wait;
  logic copy_frame;

  function automatic shift_e random_dir();
    int pick;
    pick = $urandom_range(19);
    if (pick == 0) return SHIFT_NONE;
    return (pick % 2 == 0) ? SHIFT_DROP : SHIFT_REPEAT;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      shift_frame.req    <= 1'b0;
      shift_frame.target <= '0;
      shift_frame.dir    <= SHIFT_NONE;
      shift_eq.req       <= 1'b0;
      shift_eq.target    <= '0;
      shift_eq.dir       <= SHIFT_NONE;
      frame_wait = 20;
      eq_wait    = 35;
    end else begin
      seq_t base_seq;
      seq_t frame_pick;
      base_seq   = form.start_seq + seq_t'(form.start_cnt);
      frame_pick = base_seq + seq_t'($urandom_range(9));
      copy_frame = 1'b0;

      // Repeats without gaps would grow the buffer and hide the latency figure
      if (phase == PH_UNITY) begin
        frame_wait = 1;
        eq_wait = 1;
      end

      if (shift_frame.req && (shift_frame.done || shift_frame.reject)) begin
        shift_frame.req <= 1'b0;
        frame_wait = $urandom_range(60, 0);
      end else if (!shift_frame.req) begin
        if (frame_wait > 0) frame_wait--;
        else begin
          shift_frame.req    <= 1'b1;
          shift_frame.target <= frame_pick;
          shift_frame.dir    <= random_dir();
          copy_frame = ($urandom_range(3) == 0);
        end
      end

      if (shift_eq.req && (shift_eq.done || shift_eq.reject)) begin
        shift_eq.req <= 1'b0;
        eq_wait = $urandom_range(60, 0);
      end else if (!shift_eq.req) begin
        if (eq_wait > 0 && !copy_frame) eq_wait--;
        else if (copy_frame) begin
          shift_eq.req    <= 1'b1;
          shift_eq.target <= frame_pick;
          shift_eq.dir    <= random_dir();
        end else begin
          shift_eq.req    <= 1'b1;
          shift_eq.target <= base_seq + seq_t'($urandom_range(12));
          shift_eq.dir    <= random_dir();
        end
      end
    end
  end

  // ===========================================================================
  // Model: Farrow interpolator
  // ===========================================================================
  typedef struct {
    int                count;
    logic              on_time;
    itp_blk_t          data;
    logic              flag;
    logic [GAIN_W-1:0] gain;
    logic [LOCK_W-1:0] lock;
    int                cycle_in;
  } itp_rec_t;

  itp_rec_t    itp_model[$];
  smp_t [1:0][HIST-1:0] model_history;

  function automatic int sat10(input longint value);
    if (value > 511) return 511;
    if (value < -512) return -512;
    return int'(value);
  endfunction

  // Kernel taps of the Interpolator specification, scale 2^6
  localparam int TAPS = 6;
  localparam int KERNEL[4][TAPS] = '{
      '{0, 0, 64, 0, 0, 0},
      '{11, -48, -8, 65, -25, 8},
      '{-14, 71, -110, 53, 2, -5},
      '{3, -23, 54, -54, 23, -3}
  };

  function automatic int farrow(input int x[TAPS], input int mu);
    longint branch[4];
    longint a2, a1, y;
    for (int j = 0; j < 4; j++) begin
      branch[j] = 0;
      for (int t = 0; t < TAPS; t++) branch[j] += longint'(KERNEL[j][t]) * x[t];
    end
    a2 = (branch[2] * 1024 + branch[3] * mu + 512) >>> 10;
    a1 = (branch[1] * 1024 + a2 * mu + 512) >>> 10;
    y  = (longint'(x[2]) * 65536 + a1 * mu + 32768) >>> 16;
    return sat10(y);
  endfunction

  function automatic itp_rec_t model_farrow();
    itp_rec_t rec;
    smp_t [1:0][L+HIST-1:0] window;
    rec.count   = int'(nco.count);
    rec.on_time = nco.on_time;
    rec.data    = '0;
    for (int pol = 0; pol < 2; pol++) begin
      for (int i = 0; i < L + HIST; i++) begin
        window[pol][i] = (i < HIST) ? model_history[pol][i] : smp.data[pol][i-HIST];
      end
    end
    for (int m = 0; m < rec.count; m++) begin
      int p, low, high;
      p = int'(nco.base[m]);
      low = (m > 0) ? m - 1 : 0;
      high = m + m / 4 + 2;
      if (low > L - 1) low = L - 1;
      if (high > L - 1) high = L - 1;
      for (int pol = 0; pol < 2; pol++) begin
        if (p < low || p > high) begin
          rec.data[pol][m] = '0;
        end else begin
          int taps_re[TAPS];
          int taps_im[TAPS];
          for (int t = 0; t < TAPS; t++) begin
            taps_re[t] = int'(window[pol][p+t].re);
            taps_im[t] = int'(window[pol][p+t].im);
          end
          rec.data[pol][m].re = SMP_W'(farrow(taps_re, int'(nco.mu[m])));
          rec.data[pol][m].im = SMP_W'(farrow(taps_im, int'(nco.mu[m])));
        end
      end
    end
    for (int pol = 0; pol < 2; pol++) begin
      for (int i = 0; i < HIST; i++) model_history[pol][i] = smp.data[pol][L-HIST+i];
    end
    rec.flag     = smp.cfg_mark;
    rec.gain     = smp.agc_gain;
    rec.lock     = nco.lock;
    rec.cycle_in = cycle();
    return rec;
  endfunction

  // ===========================================================================
  // Model: pairing, gearbox, requests and release
  // ===========================================================================
  typedef struct {
    symbol_t value;
    int      made;
  } msym_t;

  typedef struct {
    logic               valid;
    smp_t [1:0] sample;
    int                 made;
  } held_t;

  typedef struct {
    logic   armed;
    seq_t   target;
    shift_e dir;
    logic   done;
    logic   reject;
  } port_t;

  int      steps;
  held_t   held;
  longint  position;
  int      fill;
  longint  released;
  msym_t   buffer_q         [$];
  msym_t   last_sym;
  blk_sb_t records          [longint];
  int      last_cycle_in    [longint];
  longint  flagged;
  logic    mark_armed;
  port_t   port_f;
  port_t   port_e;
  int      pulse_slip_syms;
  logic    pulse_slip;
  logic    pulse_done;
  logic    expect_out;
  symbol_t expect_data      [S];
  blk_sb_t expect_sb;
  int      expect_start_cnt;
  seq_t    expect_start_seq;
  logic    expect_rel_valid;
  seq_t    expect_rel_seq;
  int      expect_cycle_in;
  int      quiet_cycles;

  // Independent stream check, fed with the symbols entering the gearbox
  msym_t   stream_q         [$];
  symbol_t stream_last;
  logic    stream_started;

  function automatic void model_reset();
    itp_model.delete();
    model_history = '0;
    steps = 0;
    held = '{valid: 1'b0, sample : '0, made: 0};
    position = 0;
    fill = 0;
    released = 0;
    buffer_q.delete();
    last_sym = '{value: '0, made: -1};
    records.delete();
    last_cycle_in.delete();
    flagged = -1;
    mark_armed = 1'b0;
    port_f = '{armed: 1'b0, target: '0, dir: SHIFT_NONE, done: 1'b0, reject: 1'b0};
    port_e = '{armed: 1'b0, target: '0, dir: SHIFT_NONE, done: 1'b0, reject: 1'b0};
    pulse_slip = 1'b0;
    pulse_slip_syms = 0;
    pulse_done = 1'b0;
    expect_out = 1'b0;
    expect_start_cnt = 0;
    expect_start_seq = '0;
    expect_rel_valid = 1'b0;
    expect_rel_seq = '0;
    stream_q.delete();
    stream_started = 1'b0;
    stream_last = '0;
  endfunction

  function automatic void pair(input itp_rec_t rec, input int made, output msym_t syms[$]);
    smp_t [1:0] list     [$];
    int         list_made[$];
    syms.delete();
    if (rec.count == 0) return;
    if (!rec.on_time && held.valid) begin
      list.push_back(held.sample);
      list_made.push_back(held.made);
    end
    for (int m = 0; m < rec.count; m++) begin
      smp_t [1:0] sample;
      if (m == 0 && !rec.on_time && !held.valid) continue;
      for (int pol = 0; pol < 2; pol++) sample[pol] = rec.data[pol][m];
      list.push_back(sample);
      list_made.push_back(made);
    end
    for (int i = 0; i + 1 < list.size(); i += 2) begin
      msym_t sym;
      for (int pol = 0; pol < 2; pol++) begin
        sym.value[pol][0] = list[i][pol];
        sym.value[pol][1] = list[i+1][pol];
      end
      sym.made = list_made[i];
      syms.push_back(sym);
    end
    held.valid = list.size() % 2;
    if (held.valid) begin
      held.sample = list[list.size()-1];
      held.made   = list_made[list.size()-1];
    end
  endfunction

  function automatic logic near(input seq_t a, input seq_t b);
    seq_t diff;
    diff = a - b;
    return (diff == 0) || (diff == 1) || (diff == '1);
  endfunction

  function automatic blk_sb_t record_of(input longint block);
    if (records.exists(block)) return records[block];
    return '0;
  endfunction

  // One clock of the model, with this cycle's inputs
  task automatic model_cycle();
    logic     do_step;
    itp_rec_t now;
    itp_rec_t wrec;
    msym_t    u       [$];
    msym_t    v       [$];
    logic     rel;
    int need, space, kept, lost, starts;
    seq_t next_block;
    logic hit_f, hit_e, hit;
    int idx, reach;
    shift_e dir;
    msym_t  dropped;
    port_t pf, pe;
    logic f_new, f_ok, f_take, e_new, e_ok, e_take, e_bump, f_holds;
    seq_t f_held;

    do_step = step_q;

    // Interpolants on itp belong to the block six steps back
    if (do_step) begin
      now = model_farrow();
      if (now.count == ITP_LANES) cover_count[T_COVER_FULL_COUNT]++;
      if (steps >= ITP_DELAY) begin
        itp_rec_t exp_rec;
        exp_rec = itp_model[itp_model.size()-ITP_DELAY];
        check(T_ITP,
              int'(itp.count) == exp_rec.count && itp.on_time == exp_rec.on_time
              && itp.data == exp_rec.data,
              $sformatf(
              "step %0d count %0d/%0d lane0 %h/%h lane1 %h/%h",
              steps,
              itp.count,
              exp_rec.count,
              itp.data[0][0],
              exp_rec.data[0][0],
              itp.data[0][1],
              exp_rec.data[0][1]
              ));
      end else begin
        check(T_ITP, itp.count == '0 && !itp.on_time, "count and on-time flag after reset");
      end
    end

    // Form outputs describe the previous write
    if (do_step) begin
      check(T_FORM, int'(form.start_cnt) == expect_start_cnt && form.start_seq == expect_start_seq,
            $sformatf(
            "start %0d/%0d seq %0d/%0d",
            form.start_cnt,
            expect_start_cnt,
            form.start_seq,
            expect_start_seq
            ));
    end
    check(
        T_FORM,
        form.rel_valid == expect_rel_valid && (!expect_rel_valid || form.rel_seq == expect_rel_seq),
        "rel_seq");

    // Status and handshake pulses of the previous cycle
    check(T_STAT,
          stat.eb_slip == pulse_slip && int'(stat.eb_slip_syms) == pulse_slip_syms
          && stat.shift_done == pulse_done,
          "slip or shift pulse");
    check(T_HANDSHAKE,
          shift_frame.done == port_f.done && shift_frame.reject == port_f.reject
          && shift_eq.done == port_e.done && shift_eq.reject == port_e.reject,
          $sformatf(
          "frame %b%b/%b%b eq %b%b/%b%b",
          shift_frame.done,
          shift_frame.reject,
          port_f.done,
          port_f.reject,
          shift_eq.done,
          shift_eq.reject,
          port_e.done,
          port_e.reject
          ));
    if (port_f.reject || port_e.reject) cover_count[T_COVER_REJECT]++;

    // Symbols for this write
    u.delete();
    if (do_step && steps >= WRITE_DELAY) begin
      wrec = itp_model[itp_model.size()-WRITE_DELAY];
      pair(wrec, steps - WRITE_DELAY, u);
      if (wrec.flag) begin
        flagged = steps - WRITE_DELAY;
        mark_armed = 1'b1;
      end
      foreach (u[i]) stream_q.push_back(u[i]);
    end
    if (do_step) begin
      itp_model.push_back(now);
      if (itp_model.size() > 16) void'(itp_model.pop_front());
    end

    rel = (fill >= S);
    check(T_REL_NEXT, rel_next == rel, $sformatf("fill %0d", fill));

    need = int'((S - position % S) % S);
    space = DEPTH - fill + (rel ? S : 0);
    next_block = seq_t'((position + S - 1) / S);

    // Hits
    hit_f = 1'b0;
    hit_e = 1'b0;
    idx = 0;
    reach = 0;
    dir = SHIFT_NONE;
    if (do_step && port_f.armed) begin
      seq_t d;
      d = port_f.target - next_block;
      if (d <= 1 && need + int'(d) * S < u.size() && need + int'(d) * S < space) begin
        hit_f = 1'b1;
        reach = int'(d);
        idx   = need + reach * S;
        dir   = port_f.dir;
      end
    end
    if (do_step && port_e.armed && !hit_f) begin
      seq_t d;
      d = port_e.target - next_block;
      if (d <= 1 && need + int'(d) * S < u.size() && need + int'(d) * S < space) begin
        hit_e = 1'b1;
        reach = int'(d);
        idx   = need + reach * S;
        dir   = port_e.dir;
      end
    end
    hit = hit_f || hit_e;

    // Shifted list
    v = u;
    dropped = '{value: '0, made: 0};
    if (hit && dir == SHIFT_DROP) begin
      dropped = v[idx];
      v.delete(idx);
    end else if (hit && dir == SHIFT_REPEAT) begin
      msym_t r;
      r = (idx == 0) ? last_sym : u[idx-1];
      v.insert(idx, r);
    end

    kept = (v.size() < space) ? v.size() : space;
    if (!do_step) kept = 0;
    lost   = do_step ? v.size() - kept : 0;

    // Write, with block starts in stream order
    starts = 0;
    for (int i = 0; i < kept; i++) begin
      longint pos;
      pos = position + i;
      if (pos % S == 0) begin
        longint  block;
        blk_sb_t rec;
        block = pos / S;
        rec = record_of(block);
        rec.live = 1'b1;
        rec.seq = seq_t'(block);
        rec.agc_gain = wrec.gain;
        rec.ted_lock = wrec.lock;
        rec.smp_cfg = 1'b0;
        if (mark_armed && longint'(v[i].made) > flagged) begin
          rec.smp_cfg = 1'b1;
          mark_armed  = 1'b0;
          cover_count[T_COVER_MARK]++;
        end
        records[block] = rec;
        starts++;
      end
      if (pos % S == S - 1) last_cycle_in[pos/S] = wrec.cycle_in;
      buffer_q.push_back(v[i]);
    end
    if (kept > 0) last_sym = v[kept-1];

    if (hit) begin
      longint  block;
      blk_sb_t rec;
      block = ((position + S - 1) / S) + reach;
      rec = record_of(block);
      rec.shift = dir;
      rec.shift_taps = hit_e;
      rec.dropped = (dir == SHIFT_DROP) ? dropped.value : '0;
      records[block] = rec;
      cover_count[T_COVER_SHIFT]++;
      if (dir == SHIFT_DROP && position + kept <= block * S) cover_count[T_COVER_DROP_WAIT]++;
    end

    position += kept;

    if (lost > 0) begin
      longint  block;
      blk_sb_t rec;
      int      total;
      block = position / S;
      rec = record_of(block);
      total = int'(rec.slip_syms) + lost;
      rec.slip = 1'b1;
      rec.slip_syms = SLIP_W'((total > 255) ? 255 : total);
      records[block] = rec;
      cover_count[T_COVER_SLIP]++;
      check(T_COVER_SLIP_EDGE, position % S == 0, "slip left a partial block");
      if (position % S == 0) cover_count[T_COVER_SLIP_EDGE]++;
    end

    // Release at the end of this cycle
    if (rel) begin
      longint block;
      block = released;
      for (int j = 0; j < S; j++) begin
        expect_data[j] = buffer_q[0].value;
        void'(buffer_q.pop_front());
      end
      expect_sb = records[block];
      records.delete(block);
      expect_cycle_in = last_cycle_in.exists(block) ? last_cycle_in[block] : -1;
      last_cycle_in.delete(block);
      expect_rel_seq   = expect_sb.seq;
      expect_rel_valid = 1'b1;
      released++;
    end
    fill = buffer_q.size();
    if (fill > DEPTH) check(T_OUT_DATA, 1'b0, "model buffer overflow");

    // Requests
    pf = port_f;
    pe = port_e;
    begin
      seq_t first_free;
      first_free = next_block + seq_t'(starts) + 1;
      f_new = shift_frame.req && !port_f.armed && !port_f.done && !port_f.reject;
      f_ok = (shift_frame.dir == SHIFT_DROP || shift_frame.dir == SHIFT_REPEAT) &&
          seq_ge(shift_frame.target, first_free);
      f_take = f_new && f_ok;
      f_holds = f_take || port_f.armed;
      f_held = f_take ? shift_frame.target : port_f.target;
      e_new = shift_eq.req && !port_e.armed && !port_e.done && !port_e.reject;
      e_ok = (shift_eq.dir == SHIFT_DROP || shift_eq.dir == SHIFT_REPEAT) &&
          seq_ge(shift_eq.target, first_free) && !(f_holds && near(shift_eq.target, f_held));
      e_take = e_new && e_ok;
      e_bump = port_e.armed && !hit_e && f_take && near(port_e.target, shift_frame.target);
    end
    pf.done   = hit_f;
    pf.reject = f_new && !f_ok;
    if (f_take) begin
      pf.armed = 1'b1;
      pf.target = shift_frame.target;
      pf.dir = shift_frame.dir;
    end else if (hit_f) pf.armed = 1'b0;
    if ((e_new && f_holds && near(shift_eq.target, f_held)) || e_bump) begin
      cover_count[T_COVER_CONFLICT]++;
    end
    if (starts == 2) cover_count[T_COVER_TWO_STARTS]++;
    pe.done   = hit_e;
    pe.reject = (e_new && !e_ok) || e_bump;
    if (e_take) begin
      pe.armed = 1'b1;
      pe.target = shift_eq.target;
      pe.dir = shift_eq.dir;
    end else if (hit_e || e_bump) pe.armed = 1'b0;
    port_f = pf;
    port_e = pe;

    // Registered outputs of this cycle
    pulse_slip = (lost > 0);
    pulse_slip_syms = (lost > 255) ? 255 : lost;
    pulse_done = hit;
    if (do_step) begin
      expect_start_cnt = starts;
      expect_start_seq = next_block;
      steps++;
    end
    expect_out = rel;
  endtask

  // ===========================================================================
  // Stream check from the sideband alone
  // ===========================================================================
  function automatic logic take_symbol(input symbol_t value, inout int budget);
    while (stream_q.size() > 0) begin
      if (stream_q[0].value == value) begin
        void'(stream_q.pop_front());
        return 1'b1;
      end
      if (budget == 0) return 1'b0;
      void'(stream_q.pop_front());
      budget--;
    end
    return 1'b0;
  endfunction

  function automatic void stream_block(input smp_blk_t data, input blk_sb_t sb);
    int   budget;
    logic ok;
    int   first;
    budget = sb.slip ? int'(sb.slip_syms) : 0;
    ok = 1'b1;
    first = 0;
    if (sb.shift == SHIFT_DROP) ok &= take_symbol(sb.dropped, budget);
    if (sb.shift == SHIFT_REPEAT) begin
      symbol_t value;
      for (int pol = 0; pol < 2; pol++) begin
        value[pol][0] = data[pol][0];
        value[pol][1] = data[pol][1];
      end
      ok &= stream_started && (value == stream_last);
      first = 1;
    end
    for (int j = first; j < S; j++) begin
      symbol_t value;
      for (int pol = 0; pol < 2; pol++) begin
        value[pol][0] = data[pol][2*j];
        value[pol][1] = data[pol][2*j+1];
      end
      ok &= take_symbol(value, budget);
      stream_last = value;
    end
    stream_started = 1'b1;
    if (sb.slip && sb.slip_syms != '1) ok &= (budget == 0);
    check(T_STREAM, ok, $sformatf("block %0d shift %0d slip %0d", sb.seq, sb.shift, sb.slip_syms));
  endfunction

  // ===========================================================================
  // Per-cycle checks and model update
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      quiet_cycles = 0;
    end else begin
      quiet_cycles = step_q ? quiet_cycles + 1 : 0;

      // Released block of the previous cycle
      if (rel_q) begin
        check(T_OUT_DATA, expect_out, "unexpected release");
        for (int j = 0; j < S; j++) begin
          for (int pol = 0; pol < 2; pol++) begin
            check(T_OUT_DATA,
                  blk.data[pol][2*j] == expect_data[j][pol][0]
                  && blk.data[pol][2*j+1] == expect_data[j][pol][1],
                  $sformatf("block %0d symbol %0d", expect_sb.seq, j));
          end
        end
        check(T_OUT_SB, blk.sb == expect_sb, $sformatf(
              "block %0d sideband %h/%h", expect_sb.seq, blk.sb, expect_sb));
        stream_block(blk.data, blk.sb);
        if (phase == PH_UNITY && quiet_cycles > 40 && expect_cycle_in >= 0 && !expect_sb.slip
            && expect_sb.shift == SHIFT_NONE) begin
          check(T_LATENCY, cycle() - expect_cycle_in == LATENCY, $sformatf(
                "block %0d latency %0d", expect_sb.seq, cycle() - expect_cycle_in));
        end
      end else begin
        check(T_OUT_DATA, !expect_out, "missing release");
      end

      model_cycle();
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    string outdir;
    int    failed_tests;
    int    passed_tests;
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    void'($urandom(SEED));
    phase = PH_NORMAL;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    foreach (phase_order[i]) begin
      phase <= phase_order[i];
      if (phase_order[i] == PH_RESET) begin
        repeat (PHASE_CYCLES / 4) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        cover_count[T_COVER_RESET]++;
        phase <= PH_NORMAL;
      end
      repeat (PHASE_CYCLES) @(posedge clk);
    end

    // Coverage items pass when their event was seen
    check(T_COVER_FULL_COUNT, cover_count[T_COVER_FULL_COUNT] > 0, "no step with LANES+2");
    check(T_COVER_SLIP, cover_count[T_COVER_SLIP] > 0, "no slip");
    check(T_COVER_SHIFT, cover_count[T_COVER_SHIFT] > 0, "no shift");
    check(T_COVER_DROP_WAIT, cover_count[T_COVER_DROP_WAIT] > 0, "no waiting drop");
    check(T_COVER_TWO_STARTS, cover_count[T_COVER_TWO_STARTS] > 0, "no double start");
    check(T_COVER_CONFLICT, cover_count[T_COVER_CONFLICT] > 0, "no conflict");
    check(T_COVER_SLIP_EDGE, cover_count[T_COVER_SLIP_EDGE] > 0, "no slip at a boundary");
    check(T_COVER_REJECT, cover_count[T_COVER_REJECT] > 0, "no reject");
    check(T_COVER_MARK, cover_count[T_COVER_MARK] > 0, "no mark");
    check(T_COVER_RESET, cover_count[T_COVER_RESET] > 0, "no reset");
    check(T_LATENCY, checks[T_LATENCY] > 0, "latency not measured");

    failed_tests = 0;
    passed_tests = 0;
    for (int t = 0; t < T_NUM; t++) begin
      $display("%-36s checks %8d  errors %6d  events %6d", names[t], checks[t], errors[t],
               cover_count[t]);
      if (errors[t] == 0) passed_tests++;
      else failed_tests++;
    end
    $display("TEST tb_interp: %0d passed, %0d failed", passed_tests, failed_tests);
    if (failed_tests != 0) $fatal(1, "tb_interp failed");
    $finish;
  end



endmodule
