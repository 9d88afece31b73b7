// =============================================================================
// tb_foe.sv : dl_foe smoke test, acquisition and known symbols
// =============================================================================

`timescale 1ns / 1ps

module tb_foe
  import dl_pkg::*;
  import tb_cpr_model::*;
#(
    parameter int BLOCKS = 4400,
    parameter int PERIOD = 16,
    parameter int GROUPS = 4
);

  localparam int LAT = LAT_FOE;
  localparam int FILL = LAT_MIMO;
  localparam int LEN = BLOCKS * SYMBOLS;
  localparam int FRAME = HDR_LEN + PERIOD * GROUPS;
  localparam int DET_DELAY = 2;
  localparam int UPDATE_DELAY = 23;
  localparam int STOP_STEPS = 40;
  localparam int NCO_DELAY = 25;
  localparam int LOCK_LEN = 0;
  localparam int LOCK_TH = 3;
  localparam int AVG_SHIFT = 4;
  localparam longint FINE_LIMIT[3] = '{5931642, 8388608, 11863283};
  localparam real TURN = 2.0 * 3.14159265358979323846;
  localparam longint FREQ_LIMIT = 4095 * 65536;

  // ===========================================================================
  // Clock, reset and unit
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  dl_sym_if in_if ();
  dl_ksym_if out_if ();
  dl_map_if map_if ();
  dl_pilot_if pilot_if ();
  dl_cfg_if cfg_if ();
  dl_ctl_if ctl_if ();
  dl_stat_if stat_if ();

  assign out_if.step = in_if.step;

  dl_foe u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (in_if),
      .out   (out_if),
      .map   (map_if),
      .pilot (pilot_if),
      .cfg_if(cfg_if),
      .ctl   (ctl_if),
      .stat  (stat_if)
  );

  // ===========================================================================
  // Log for the model
  // ===========================================================================
  int log_fd;
  bit log_on = 1'b0;

  // The output of a step is the one shown in it, and the status is the one
  // its clock edge leaves, as the model reports them.
  always @(posedge clk) begin
    if (log_on && rst_n && in_if.step) begin
      string line;
      $fwrite(log_fd, "S %h %h %h %h %h %h %h\n", in_if.sb, in_if.data, ctl_if.foe_run,
              map_if.valid, map_if.target, map_if.hdr_sel, map_if.pos);
      line = $sformatf("O %h %h %h %h", out_if.sb.seq, out_if.data, out_if.ksb, out_if.foe_phase);
      #0.1;
      $fwrite(log_fd, "%s %h %h %h %h\n", line, stat_if.foe_freq, stat_if.foe_loaded,
              stat_if.foe_perr, stat_if.foe_final);
    end
  end

  task automatic log_run(string name, int fmt, int kp, int ki, int hdr_avg,
                         bit [PILOT_BITS-1:0] bank_bits);
    $fwrite(log_fd, "X %s %h %h %h %h %h %h %h %h\n", name, fmt, kp, ki, 0, PERIOD, GROUPS,
            hdr_avg, bank_bits);
    log_on = 1'b1;
  endtask

  // ===========================================================================
  // Stimulus, mapping plan and captured output
  // ===========================================================================
  longint sym_re[2][LEN];
  longint sym_im[2][LEN];

  typedef struct {
    int target;
    int pos[2];
    int sel[2];
  } map_plan_t;

  map_plan_t               plan          [       2];

  sym_blk_t                got_data      [BLOCKS+1];
  phase_t    [SYMBOLS-1:0] got_phase     [BLOCKS+1];
  ksb_blk_t                got_ksb       [BLOCKS+1];
  blk_sb_t                 got_sb        [BLOCKS+1];
  int                      got_freq      [BLOCKS+1];
  bit                      got_final     [BLOCKS+1];

  real                     settled;
  int                      stop_from = 0;
  int                      stop_to = 0;
  int                      passed = 0;
  int                      failed = 0;
  int                      shown = 0;

  // Steps with foe_run low, as dl_mon drives it across a restart
  function automatic bit stopped(int k);
    return (k >= stop_from) && (k < stop_to);
  endfunction

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic real gauss();
    real a;
    real b;
    a = uniform() + 1.0e-12;
    b = uniform();
    return $sqrt(-2.0 * $ln(a)) * $cos(TURN * b);
  endfunction

  task automatic make_stimulus(real offset, real amp, real noise);
    for (int p = 0; p < 2; p++) begin
      real start;
      start = uniform();
      for (int i = 0; i < LEN; i++) begin
        real angle;
        angle = TURN * (start + offset * i + 0.125 + 0.25 * $urandom_range(3));
        sym_re[p][i] = clip(longint'($floor(amp * ($cos(angle) + noise * gauss()) + 0.5)), SYM_W);
        sym_im[p][i] = clip(longint'($floor(amp * ($sin(angle) + noise * gauss()) + 0.5)), SYM_W);
      end
    end
  endtask

  // ===========================================================================
  // Frequency-lock test: two windows in a row on the mean word and mean error
  // ===========================================================================
  typedef struct {
    int     count;
    longint freq_sum;
    longint error_sum;
    int     mean;
    bit     valid;
    bit     pass;
  } lock_t;

  localparam lock_t LOCK_CLEAR = '{
      count: 0,
      freq_sum: 0,
      error_sum: 0,
      mean: 0,
      valid: 0,
      pass: 0
  };

  // One loop update with the frequency before it and its detector error.
  // Returns 1 when the update sets the tag.
  function automatic bit lock_update(inout lock_t lock, input int freq, input int error);
    int     n;
    longint freq_sum;
    longint error_sum;
    int     mean;
    bit     pass;
    bit     set;
    n         = LOCK_LEN + 5;
    freq_sum  = lock.freq_sum + freq;
    error_sum = lock.error_sum + error;
    if (lock.count + 1 < (1 << n)) begin
      lock.count++;
      lock.freq_sum  = freq_sum;
      lock.error_sum = error_sum;
      return 1'b0;
    end
    mean = int'(freq_sum >>> n);
    pass = lock.valid && (mean - lock.mean <= (1 << LOCK_TH)) &&
        (lock.mean - mean <= (1 << LOCK_TH)) && (error_sum <= (longint'(1) << (LOCK_TH + n + 1))) &&
        (-error_sum <= (longint'(1) << (LOCK_TH + n + 1)));
    set = pass && lock.pass;
    lock.pass = pass;
    lock.mean = mean;
    lock.valid = 1'b1;
    lock.count = 0;
    lock.freq_sum = 0;
    lock.error_sum = 0;
    return set;
  endfunction

  // ===========================================================================
  // Model: detector, loop, NCO, derotation and marks
  // ===========================================================================
  function automatic void normalize(longint re, longint im, output longint nre, output longint nim);
    longint u;
    longint v;
    int     b;
    u = (re < 0) ? -re - 1 : re;
    v = (im < 0) ? -im - 1 : im;
    b = bit_length(u | v);
    if (b > 12) begin
      nre = re >>> (b - 12);
      nim = im >>> (b - 12);
    end else begin
      nre = re <<< (12 - b);
      nim = im <<< (12 - b);
    end
  endfunction

  function automatic int signed16(int value);
    value = value & 65535;
    return (value >= 32768) ? value - 65536 : value;
  endfunction

  task automatic check(string name, bit [1:0][PILOT_BITS-1:0] banks, int bank, int freeze_block,
                       int kp, int ki);
    int     freq_after[BLOCKS+1];
    bit     tag_after [BLOCKS+1];
    lock_t  lock;
    bit     tag;
    int     tag_block;
    longint integ;
    longint word;
    longint updates;
    longint avg_re;
    longint avg_im;
    int     shift;
    int     phi;
    int     bad;
    longint limit;
    limit     = FREQ_LIMIT;
    integ     = 0;
    word      = 0;
    updates   = 0;
    avg_re    = 0;
    avg_im    = 0;
    phi       = 0;
    bad       = 0;
    lock      = LOCK_CLEAR;
    tag       = 1'b0;
    tag_block = 0;

    for (int b = 1; b <= BLOCKS; b++) begin
      longint zr;
      longint zi;
      int     angle;
      int     error;
      int     ok;
      int     w;
      longint ei;
      longint ep;
      longint isum;
      longint wsum;

      // Detector
      zr = 0;
      zi = 0;
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          int     i;
          longint ar;
          longint ai;
          longint br;
          longint bi;
          longint dr;
          longint di;
          longint sr;
          longint si;
          int     fine;
          int     square_shift;
          i  = (b - 1) * SYMBOLS + n;
          ar = (b <= FILL) ? 0 : sym_re[p][i];
          ai = (b <= FILL) ? 0 : sym_im[p][i];
          br = (i < 2 || (i - 2) / SYMBOLS + 1 <= FILL) ? 0 : sym_re[p][i-2];
          bi = (i < 2 || (i - 2) / SYMBOLS + 1 <= FILL) ? 0 : sym_im[p][i-2];
          dr = ar * br + ai * bi;
          di = ai * br - ar * bi;
          normalize(dr, di, dr, di);
          square_shift = (dr * dr + di * di >= longint'(1) <<< 24) ? 14 : 12;
          sr = round_shift(dr * dr - di * di, square_shift);
          si = round_shift(2 * dr * di, square_shift);
          fine = 0;
          foreach (FINE_LIMIT[k]) begin
            if (dr * dr + di * di >= FINE_LIMIT[k] <<< (square_shift - 12)) fine++;
          end
          zr += round_shift(sr * sr - si * si, 10 + fine);
          zi += round_shift(2 * sr * si, 10 + fine);
        end
      end
      if (b > FILL) begin
        avg_re = avg_re - (avg_re >>> AVG_SHIFT) + zr;
        avg_im = avg_im - (avg_im >>> AVG_SHIFT) + zi;
      end
      angle = vector_angle(avg_re, avg_im);

      // Loop update from this block
      error = signed16(angle - 8 * ((b > DET_DELAY) ? freq_after[b-DET_DELAY] : 0)) >>> 3;
      shift = bit_length(updates) - 1;
      if (shift < 6) shift = 6;
      if (shift > ki) shift = ki;
      ei   = (longint'(error) <<< 16) >>> shift;
      ep   = (longint'(error) <<< 16) >>> kp;
      isum = integ + ei;
      wsum = isum + ep;
      if (b > FILL && b < freeze_block && !stopped(b + UPDATE_DELAY)) begin
        if (lock_update(lock, int'(word >>> 16), error)) begin
          if (!tag) tag_block = b;
          tag = 1'b1;
        end
        integ = (isum > limit) ? limit : (isum < -limit) ? -limit : isum;
        word  = (wsum > limit) ? limit : (wsum < -limit) ? -limit : wsum;
        updates++;
      end
      if (stopped(b + UPDATE_DELAY)) begin
        integ   = 0;
        word    = 0;
        updates = 0;
        lock    = LOCK_CLEAR;
        tag     = 1'b0;
      end
      freq_after[b] = int'(word >>> 16);
      tag_after[b] = tag;

      // NCO and output
      w = (b > NCO_DELAY) ? freq_after[b-NCO_DELAY] : 0;
      ok = 1;
      for (int n = 0; n < SYMBOLS; n++) begin
        int theta;
        theta = (phi + n * w) & 65535;
        if (got_phase[b][n] != phase_t'(theta)) ok = 0;
        for (int p = 0; p < 2; p++) begin
          int     i;
          longint rr;
          longint ri;
          i = (b - 1) * SYMBOLS + n;
          derotate((b <= FILL) ? 0 : sym_re[p][i], (b <= FILL) ? 0 : sym_im[p][i], theta, rr, ri);
          if (got_data[b][p][n].re != SYM_W'(rr) || got_data[b][p][n].im != SYM_W'(ri)) ok = 0;
        end
      end
      phi = (phi + SYMBOLS * w) & 65535;

      // Marks and known symbols
      for (int o = 0; o < 2; o++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          ksb_t exp;
          int   m;
          exp = '{mark: MARK_DATA, known: 2'b00};
          m   = -1;
          if (b >= plan[1].target) m = 1;
          else if (b >= plan[0].target) m = 0;
          if (m >= 0) begin
            int j;
            int sel;
            sel = plan[m].sel[o];
            j   = (plan[m].pos[o] + (b - plan[m].target) * SYMBOLS + n) % FRAME;
            if (j < HDR_LEN) begin
              exp.mark  = MARK_HEADER;
              exp.known = banks[bank][2*HDR_LEN*sel+2*j+:2];
            end else if ((j - HDR_LEN) % PERIOD == 0) begin
              exp.mark  = MARK_PILOT;
              exp.known = banks[bank][4*HDR_LEN+2*MAX_PILOTS*sel+2*((j-HDR_LEN)/PERIOD)+:2];
            end
          end
          if (got_ksb[b][o][n] != exp) ok = 0;
        end
      end

      if (got_freq[b] != ((b > NCO_DELAY - 1) ? freq_after[b-NCO_DELAY+1] : 0)) ok = 0;
      if (got_sb[b].seq != seq_t'(b - 1)) ok = 0;
      if (got_sb[b].fo_final != ((b > NCO_DELAY) ? tag_after[b-NCO_DELAY] : 1'b0)) ok = 0;

      if (ok != 0) passed++;
      else begin
        failed++;
        bad++;
        if (shown < 6) begin
          $display("%s block %0d: phase %0d exp %0d freq %0d exp %0d", name, b, got_phase[b][0],
                   phi, got_freq[b], (b > NCO_DELAY - 1) ? freq_after[b-NCO_DELAY+1] : 0);
          shown++;
        end
      end
    end
    settled = 0.0;
    for (int b = BLOCKS - 399; b <= BLOCKS; b++) settled += real'(got_freq[b]) / 400.0;
    $display("%s: mean frequency over the last 400 blocks %0.1f, %0d block errors", name, settled,
             bad);
    $display("%s: settled tag from the update of block %0d, set at the end %0d", name, tag_block,
             tag);
  endtask

  // ===========================================================================
  // One run with two mappings
  // ===========================================================================
  task automatic run(real offset, real amp, real noise, int kp, int ki, int bank, int freeze_block,
                     int stop_at, string name);
    bit  [1:0][PILOT_BITS-1:0] banks;
    int                        sent;
    int                        steps;
    real                       tolerance;
    tolerance = (noise > 0.1) ? 0.05 * ((offset < 0.0) ? -offset : offset) * 65536.0 + 16.0 : 24.0;
    stop_from = stop_at;
    stop_to   = (stop_at > 0) ? stop_at + STOP_STEPS : 0;
    make_stimulus(offset, amp, noise);
    for (int k = 0; k < PILOT_BITS; k += 32) begin
      banks[0][k+:32] = $urandom;
      banks[1][k+:32] = $urandom;
    end
    plan[0]                 = '{target: FILL + 30, pos: '{70, 5}, sel: '{1, 0}};
    plan[1]                 = '{target: FILL + 200, pos: '{FRAME - 3, 64}, sel: '{0, 0}};

    rst_n                   = 1'b0;
    cfg_if.cfg              = '0;
    cfg_if.cfg.foe_kp_shift = 5'(kp);
    cfg_if.cfg.foe_ki_shift = 5'(ki);
    cfg_if.cfg.foe_lock_len = 3'(LOCK_LEN);
    cfg_if.cfg.foe_lock_th  = 3'(LOCK_TH);
    cfg_if.cfg.pilot_period = 8'(PERIOD);
    cfg_if.cfg.pilot_groups = 8'(GROUPS);
    cfg_if.cfg.pilot_bank   = bank[0];
    cfg_if.pend             = 1'b0;
    cfg_if.smp_pend         = 1'b0;
    cfg_if.target           = '0;
    pilot_if.bank           = banks;
    map_if.valid            = 1'b0;
    map_if.target           = '0;
    map_if.pos              = '0;
    map_if.hdr_sel          = '0;
    in_if.step              = 1'b0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    if (pilot_if.foe_bank != bank[0] || out_if.sb != '0 || out_if.ksb != '0) begin
      failed++;
      $display("%s: after reset foe_bank %0d (expected %0d), sideband not clear", name,
               pilot_if.foe_bank, bank);
    end else begin
      passed++;
    end
    if (freeze_block > BLOCKS) log_run(name, 0, kp, ki, 0, banks[bank]);
    cfg_if.cfg.foe_freeze = 1'b1;
    cfg_if.pend           = (freeze_block <= BLOCKS);
    cfg_if.target         = seq_t'(freeze_block - 1);

    sent                  = 0;
    steps                 = 0;
    while (sent < BLOCKS) begin
      @(posedge clk);
      #0.5;
      if ($urandom_range(4) == 0) begin
        in_if.step = 1'b0;
      end else begin
        sent++;
        in_if.step = 1'b1;
        ctl_if.foe_run = !stopped(sent);
        in_if.sb = '0;
        in_if.sb.seq = seq_t'(sent - 1);
        in_if.sb.live = (sent > FILL);
        for (int n = 0; n < SYMBOLS; n++) begin
          for (int p = 0; p < 2; p++) begin
            in_if.data[p][n].re = SYM_W'(sym_re[p][(sent-1)*SYMBOLS+n]);
            in_if.data[p][n].im = SYM_W'(sym_im[p][(sent-1)*SYMBOLS+n]);
          end
        end
        for (int m = 0; m < 2; m++) begin
          if (sent == plan[m].target - 6) begin
            map_if.valid  = 1'b1;
            map_if.target = seq_t'(plan[m].target - 1);
            for (int o = 0; o < 2; o++) begin
              map_if.pos[o]     = POS_W'(plan[m].pos[o]);
              map_if.hdr_sel[o] = plan[m].sel[o][0];
            end
          end
        end
      end
      @(negedge clk);
      if (in_if.step) begin
        steps++;
        if (steps > LAT) begin
          got_data[steps-LAT]  = out_if.data;
          got_phase[steps-LAT] = out_if.foe_phase;
          got_ksb[steps-LAT]   = out_if.ksb;
          got_sb[steps-LAT]    = out_if.sb;
        end
        // Frequency seen by the NCO of the block now entering
        got_freq[steps]  = int'(stat_if.foe_freq);
        got_final[steps] = stat_if.foe_final;
      end
    end
    for (int k = 0; k < LAT; k++) begin
      @(posedge clk);
      #0.5 in_if.step = 1'b1;
      @(negedge clk);
      steps++;
      got_data[steps-LAT]  = out_if.data;
      got_phase[steps-LAT] = out_if.foe_phase;
      got_ksb[steps-LAT]   = out_if.ksb;
      got_sb[steps-LAT]    = out_if.sb;
    end
    @(posedge clk);
    #0.5 in_if.step = 1'b0;
    log_on = 1'b0;
    check(name, banks, bank, freeze_block, kp, ki);
    stop_from = 0;
    stop_to   = 0;
    if (pilot_if.foe_bank != bank[0]) begin
      failed++;
      $display("%s: foe_bank %0d, expected %0d", name, pilot_if.foe_bank, bank);
    end
    if (freeze_block <= BLOCKS) begin
      passed++;
    end else if (settled - offset * 65536.0 > tolerance || offset * 65536.0 - settled > tolerance) begin
      failed++;
      $display("%s: loop settled at %0.1f, offset is %0.1f", name, settled, offset * 65536.0);
    end else begin
      passed++;
    end
  endtask

  // ===========================================================================
  // Settled-frequency tag against the loop word
  // ===========================================================================
  // Every rise of stat.foe_final must come with the loop word within
  // SETTLE_TOL of the offset, and the tag must be set at the end of the run.
  // The tag needs a mean detector error of at most 2B over a window, and the
  // word jitters about its mean by a few units, so the bound is 3B. The
  // status sampled in step k is the one left by step k - 1.
  localparam int SETTLE_TOL = 3 << LOCK_TH;

  task automatic check_settling(string name, real offset, int stop_at);
    int  first;
    int  near;
    int  early;
    real target;
    target = offset * 65536.0;
    early  = 0;
    first  = FILL + 1 + UPDATE_DELAY;
    near   = 0;
    for (int k = 2; k <= BLOCKS; k++) begin
      int  update;
      real miss;
      update = k - first;
      miss   = real'(got_freq[k]) - target;
      if (stop_at > 0 && k - 1 >= stop_at && k - 1 < stop_at + STOP_STEPS) begin
        first = k;
        near  = 0;
      end else if (near == 0 && update > 0 && miss <= real'(SETTLE_TOL) &&
                   miss >= -real'(SETTLE_TOL)) begin
        near = update;
      end
      if (got_final[k] && !got_final[k-1]) begin
        $display("%s: foe_final set by update %0d after foe_run rose (step %0d), loop word %0d",
                 name, update, k - 1, got_freq[k]);
        if (miss > real'(SETTLE_TOL) || miss < -real'(SETTLE_TOL)) early++;
      end
    end
    $display("%s: loop word within %0d of %0.1f from update %0d of the last start", name,
             SETTLE_TOL, target, near);
    if (early == 0 && got_final[BLOCKS]) begin
      passed++;
    end else begin
      failed++;
      $display("%s: foe_final set %0d times with the loop word beyond %0d, at the end %0d", name,
               early, SETTLE_TOL, got_final[BLOCKS]);
    end
  endtask

  // ===========================================================================
  // Data-aided runs: 16QAM or 64QAM superframes
  // ===========================================================================
  localparam int DA_REQ_DELAY = 21;
  localparam int OUT_DELAY = 4;
  localparam int PERR_START = 524287;
  localparam int OFF = 8;
  // The pilot loop gain per update grows with the pilots in the loop delay
  localparam int DA_KP = 9 + $clog2(SYMBOLS / 4);
  // With pilots in every block the loop updates once per block and needs a
  // smaller integral gain to stay damped
  localparam int DA_KI_STEP = (PERIOD <= SYMBOLS) ? 7 : 3;

  int     da_pos    [       2];
  int     da_sel    [       2];
  int     da_target [       2];
  logic   got_loaded[BLOCKS+1];
  logic   got_clamp [BLOCKS+1];
  int     got_perr  [BLOCKS+1];
  longint out_re    [BLOCKS+1] [2][SYMBOLS];
  longint out_im    [BLOCKS+1] [2][SYMBOLS];
  ksb_t   exp_ksb   [BLOCKS+1] [2][SYMBOLS];
  int     exp_index [BLOCKS+1] [2][SYMBOLS];

  function automatic int frame_pos(int o, int n);
    int j;
    j = (da_pos[o] + n - (da_target[0] - 1) * SYMBOLS) % FRAME;
    return (j < 0) ? j + FRAME : j;
  endfunction

  function automatic logic [1:0] known_at(bit [1:0][PILOT_BITS-1:0] banks, int bank, int sel,
                                          int j);
    if (j < HDR_LEN) return banks[bank][2*HDR_LEN*sel+2*j+:2];
    return banks[bank][4*HDR_LEN+2*MAX_PILOTS*sel+2*((j-HDR_LEN)/PERIOD)+:2];
  endfunction

  function automatic longint header_weight(int j);
    return longint'((j * (HDR_LEN - j)) >>> 4);
  endfunction

  function automatic int quadrant(logic [1:0] q);
    return 2 * q[1] + (q[0] ^ q[1]);
  endfunction

  task automatic make_qam(real offset, int fmt, real noise, bit [1:0][PILOT_BITS-1:0] banks,
                          int bank);
    int  levels;
    real grid;
    levels = grid_levels(fmt);
    grid   = grid_step(fmt);
    for (int p = 0; p < 2; p++) begin
      real start;
      start = uniform();
      for (int i = 0; i < LEN; i++) begin
        int  j;
        real re;
        real im;
        real angle;
        j = frame_pos(p, i);
        if (j < HDR_LEN || (j - HDR_LEN) % PERIOD == 0) begin
          logic [1:0] q;
          q  = known_at(banks, bank, da_sel[p], j);
          re = q[0] ? -128.0 : 128.0;
          im = q[1] ? -128.0 : 128.0;
        end else begin
          re = (2 * $urandom_range(levels - 1) - levels + 1) * grid;
          im = (2 * $urandom_range(levels - 1) - levels + 1) * grid;
        end
        angle = TURN * (start + offset * i);
        sym_re[p][i] = clip(
            longint'($floor(re * $cos(angle) - im * $sin(angle) + noise * gauss() + 0.5)), SYM_W);
        sym_im[p][i] = clip(
            longint'($floor(re * $sin(angle) + im * $cos(angle) + noise * gauss() + 0.5)), SYM_W);
      end
    end
  endtask

  // Model of the loop, NCO, derotation and data-aided detector by steps
  task automatic check_da(string name, bit [1:0][PILOT_BITS-1:0] banks, int bank, int kp, int ki,
                          int hdr_avg);
    int     f_after   [BLOCKS+DA_REQ_DELAY+OFF];
    int     n_after   [BLOCKS+DA_REQ_DELAY+OFF];
    longint e_after   [BLOCKS+DA_REQ_DELAY+OFF];
    int     c_after   [BLOCKS+DA_REQ_DELAY+OFF];
    int     t_after   [BLOCKS+DA_REQ_DELAY+OFF];
    int     req_kind  [               BLOCKS+1];
    int     req_angle [               BLOCKS+1];
    int     collect   [                      2];
    longint integ;
    longint word;
    longint filter;
    longint coarse_re;
    longint coarse_im;
    longint limit;
    int     phi;
    int     bad;
    int     loads;
    int     clamp;
    int     headers;
    int     needed;
    lock_t  lock;
    int     tag;
    int     tag_step;
    lock      = LOCK_CLEAR;
    tag       = 0;
    tag_step  = 0;
    needed    = 1 << ((hdr_avg > 4) ? 4 : hdr_avg);
    clamp     = 0;
    headers   = 0;
    limit     = FREQ_LIMIT;
    integ     = 0;
    word      = 0;
    filter    = PERR_START;
    coarse_re = 0;
    coarse_im = 0;
    phi       = 0;
    bad       = 0;
    loads     = 0;
    collect   = '{0, 0};
    for (int k = 0; k < BLOCKS + DA_REQ_DELAY + OFF; k++) begin
      f_after[k] = 0;
      n_after[k] = 0;
      c_after[k] = 0;
      t_after[k] = 0;
      e_after[k] = PERR_START;
    end
    for (int b = 0; b <= BLOCKS; b++) req_kind[b] = 0;

    for (int k = 1; k <= BLOCKS + DA_REQ_DELAY; k++) begin
      int loaded_now;
      int set_now;
      int b;
      int stop_now;
      loaded_now = n_after[k-1+OFF];
      set_now    = 0;
      stop_now   = stopped(k);

      // Loop update made in step k
      b          = k - DA_REQ_DELAY;
      if (stop_now != 0) begin
        integ = 0;
        word  = 0;
        clamp = 0;
        lock  = LOCK_CLEAR;
        tag   = 0;
      end else if (b >= 1 && b <= BLOCKS && req_kind[b] == 1 && loaded_now == 0) begin
        longint sum;
        sum = word + (longint'(signed16(req_angle[b])) <<< 16);
        clamp = (sum > limit || sum < -limit) ? 1 : 0;
        sum = (sum > limit) ? limit : (sum < -limit) ? -limit : sum;
        integ = sum;
        word = sum;
        set_now = 1;
        loads++;
        lock = LOCK_CLEAR;
      end else if (b >= 1 && b <= BLOCKS && req_kind[b] == 2) begin
        longint e;
        longint ei;
        longint ep;
        longint isum;
        longint wsum;
        e = signed16(req_angle[b]);
        // A pilot error is a phase, so it adds nothing to the error sum
        if (lock_update(lock, int'(word >>> 16), 0)) begin
          if (tag == 0) tag_step = k;
          tag = 1;
        end
        ei = (e <<< 16) >>> ki;
        ep = (e <<< 16) >>> kp;
        isum = integ + ei;
        wsum = integ + ei + ep;
        clamp = (isum > limit || isum < -limit || wsum > limit || wsum < -limit) ? 1 : 0;
        integ = (isum > limit) ? limit : (isum < -limit) ? -limit : isum;
        word = (wsum > limit) ? limit : (wsum < -limit) ? -limit : wsum;
        filter = filter - (filter >>> 3) + ((e < 0) ? -e : e);
      end
      if ((k - OUT_DELAY == da_target[0]) || (k - OUT_DELAY == da_target[1]) || stop_now != 0) begin
        loaded_now = 0;
        filter = PERR_START;
      end else if (set_now != 0) begin
        loaded_now = 1;
      end
      n_after[k+OFF] = loaded_now;
      f_after[k+OFF] = int'(word >>> 16);
      e_after[k+OFF] = filter;
      c_after[k+OFF] = clamp;
      t_after[k+OFF] = tag;

      // Block k on the output
      if (k <= BLOCKS) begin
        int ok;
        int w;
        int m;
        ok = 1;
        w  = f_after[k-2+OFF];
        m  = (k >= da_target[1]) ? 1 : (k >= da_target[0]) ? 0 : -1;
        for (int n = 0; n < SYMBOLS; n++) begin
          int theta;
          theta = (phi + n * w) & 65535;
          if (got_phase[k][n] != phase_t'(theta)) ok = 0;
          for (int p = 0; p < 2; p++) begin
            int     i;
            longint rr;
            longint ri;
            ksb_t   exp;
            i = (k - 1) * SYMBOLS + n;
            derotate((k <= FILL) ? 0 : sym_re[p][i], (k <= FILL) ? 0 : sym_im[p][i], theta, rr, ri);
            out_re[k][p][n] = rr;
            out_im[k][p][n] = ri;
            if (got_data[k][p][n].re != SYM_W'(rr) || got_data[k][p][n].im != SYM_W'(ri)) ok = 0;
            exp = '{mark: MARK_DATA, known: 2'b00};
            exp_index[k][p][n] = -1;
            if (m >= 0 && k > FILL) begin
              int j;
              j = frame_pos(p, i);
              if (j < HDR_LEN) begin
                exp.mark = MARK_HEADER;
                exp_index[k][p][n] = j;
              end else if ((j - HDR_LEN) % PERIOD == 0) begin
                exp.mark = MARK_PILOT;
              end
              if (exp.mark != MARK_DATA) exp.known = known_at(banks, bank, da_sel[p], j);
            end
            exp_ksb[k][p][n] = exp;
            if (got_ksb[k][p][n] != exp) ok = 0;
          end
        end
        phi = (phi + SYMBOLS * w) & 65535;
        if (got_freq[k] != f_after[k-1+OFF]) ok = 0;
        if (got_loaded[k] != n_after[k-1+OFF][0]) ok = 0;
        if (got_perr[k] != int'(e_after[k-1+OFF] >>> 3)) ok = 0;
        if (got_clamp[k] != c_after[k-1+OFF][0]) ok = 0;
        if (got_sb[k].fo_final != t_after[k-2+OFF][0]) ok = 0;
        if (ok != 0) passed++;
        else begin
          failed++;
          bad++;
          if (shown < 6) begin
            $display("%s block %0d: phase %0d freq %0d exp %0d loaded %0d exp %0d perr %0d exp %0d",
                     name, k, got_phase[k][0], got_freq[k], f_after[k-1+OFF], got_loaded[k],
                     n_after[k-1+OFF], got_perr[k], e_after[k-1+OFF] >>> 3);
            shown++;
          end
        end
      end

      // Detector front of the block on the output in step k
      b = k - OUT_DELAY;
      if (b >= 1 && b <= BLOCKS) begin
        int     taken;
        int     hold_off;
        int     next      [2];
        int     complete;
        longint pilot_re;
        longint pilot_im;
        int     pilot_any;
        taken    = (b == da_target[0]) || (b == da_target[1]) || stopped(k);
        hold_off = (n_after[k-1+OFF] != 0) && !taken;
        if (taken) begin
          coarse_re = 0;
          coarse_im = 0;
          headers   = 0;
        end
        for (int o = 0; o < 2; o++) begin
          int state;
          int start;
          int finish;
          state  = taken ? 0 : collect[o];
          start  = 0;
          finish = 0;
          for (int n = 0; n < SYMBOLS; n++) begin
            if (exp_index[b][o][n] == 0) start = 1;
            if (exp_index[b][o][n] == HDR_LEN - 1) finish = 1;
          end
          for (int n = 0; n < SYMBOLS; n++) begin
            int counted;
            counted = 0;
            if (exp_ksb[b][o][n].mark == MARK_HEADER && !hold_off) begin
              if (state == 1) counted = 1;
              if (state == 0 && start != 0 && exp_index[b][o][n] != 0) counted = 1;
            end
            if (counted != 0) begin
              longint ar;
              longint ai;
              longint br;
              longint bi;
              longint dr;
              longint di;
              int     turn;
              ar = out_re[b][o][n];
              ai = out_im[b][o][n];
              br = (n == 0) ? out_re[b-1][o][SYMBOLS-1] : out_re[b][o][n-1];
              bi = (n == 0) ? out_im[b-1][o][SYMBOLS-1] : out_im[b][o][n-1];
              dr = (ar * br + ai * bi) * header_weight(exp_index[b][o][n]);
              di = (ai * br - ar * bi) * header_weight(exp_index[b][o][n]);
              turn = (quadrant(exp_ksb[b][o][n].known) - quadrant(
                      (n == 0) ? exp_ksb[b-1][o][SYMBOLS-1].known : exp_ksb[b][o][n-1].known)) & 3;
              case (turn)
                0: begin
                  coarse_re += dr;
                  coarse_im += di;
                end
                1: begin
                  coarse_re += di;
                  coarse_im -= dr;
                end
                2: begin
                  coarse_re -= dr;
                  coarse_im -= di;
                end
                default: begin
                  coarse_re -= di;
                  coarse_im += dr;
                end
              endcase
            end
          end
          if (hold_off) next[o] = 0;
          else if (state == 0 && start != 0) next[o] = 1;
          else if (state == 1 && finish != 0) next[o] = 2;
          else next[o] = state;
        end
        complete = (next[0] == 2) && (next[1] == 2) ? 1 : 0;
        if (complete != 0 && headers + 1 < needed) begin
          complete = 0;
          headers++;
          next = '{0, 0};
        end
        pilot_re  = 0;
        pilot_im  = 0;
        pilot_any = 0;
        for (int n = 0; n < SYMBOLS; n++) begin
          if (exp_ksb[b][0][n].mark == MARK_PILOT) begin
            longint hr;
            longint hi;
            hr = exp_ksb[b][0][n].known[0] ? -1 : 1;
            hi = exp_ksb[b][0][n].known[1] ? -1 : 1;
            pilot_re += out_re[b][0][n] * hr + out_im[b][0][n] * hi;
            pilot_im += out_im[b][0][n] * hr - out_re[b][0][n] * hi;
            pilot_any = 1;
          end
        end
        if (complete != 0) begin
          if (b > FILL) begin
            req_kind[b]  = 1;
            req_angle[b] = vector_angle(coarse_re >>> 8, coarse_im >>> 8);
          end
          coarse_re = 0;
          coarse_im = 0;
          headers   = 0;
          collect   = '{0, 0};
        end else begin
          collect = next;
          if (b > FILL && pilot_any != 0 && n_after[b-2+OFF] != 0) begin
            req_kind[b]  = 2;
            req_angle[b] = vector_angle(pilot_re, pilot_im);
          end
        end
      end
    end
    settled = 0.0;
    for (int b = BLOCKS - 399; b <= BLOCKS; b++) settled += real'(got_freq[b]) / 400.0;
    $display(
        "%s: %0d loads, mean frequency over the last 400 blocks %0.1f, pilot error %0d, %0d block errors",
        name, loads, settled, got_perr[BLOCKS], bad);
    $display("%s: settled tag from the update of step %0d, set at the end %0d", name, tag_step,
             tag);
  endtask

  task automatic run_da(real offset, int fmt, real noise, int kp, int ki, int bank, int remap,
                        int hdr_avg, int stop_at, string name);
    bit [1:0][PILOT_BITS-1:0] banks;
    int                       sent;
    int                       steps;
    for (int k = 0; k < PILOT_BITS; k += 32) begin
      banks[0][k+:32] = $urandom;
      banks[1][k+:32] = $urandom;
    end
    da_target[0] = FILL + 30;
    da_target[1] = (remap != 0) ? BLOCKS / 2 : BLOCKS + 100;
    stop_from    = stop_at;
    stop_to      = (stop_at > 0) ? stop_at + STOP_STEPS : 0;
    make_qam(offset, fmt, noise, banks, bank);

    rst_n                   = 1'b0;
    cfg_if.cfg              = '0;
    cfg_if.cfg.fmt          = fmt_e'(fmt);
    cfg_if.cfg.foe_kp_shift = 5'(kp);
    cfg_if.cfg.foe_ki_shift = 5'(ki);
    cfg_if.cfg.foe_hdr_avg  = 3'(hdr_avg);
    cfg_if.cfg.foe_lock_len = 3'(LOCK_LEN);
    cfg_if.cfg.foe_lock_th  = 3'(LOCK_TH);
    cfg_if.cfg.pilot_period = 8'(PERIOD);
    cfg_if.cfg.pilot_groups = 8'(GROUPS);
    cfg_if.cfg.pilot_bank   = bank[0];
    cfg_if.pend             = 1'b0;
    cfg_if.smp_pend         = 1'b0;
    cfg_if.target           = '0;
    pilot_if.bank           = banks;
    map_if.valid            = 1'b0;
    map_if.target           = '0;
    map_if.pos              = '0;
    map_if.hdr_sel          = '0;
    in_if.step              = 1'b0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    log_run(name, fmt, kp, ki, hdr_avg, banks[bank]);

    sent  = 0;
    steps = 0;
    while (sent < BLOCKS + LAT) begin
      @(posedge clk);
      #0.5;
      if ($urandom_range(4) == 0) begin
        in_if.step = 1'b0;
      end else begin
        sent++;
        in_if.step = 1'b1;
        ctl_if.foe_run = !stopped(sent);
        in_if.sb = '0;
        in_if.sb.seq = seq_t'(sent - 1);
        in_if.sb.live = (sent > FILL);
        for (int n = 0; n < SYMBOLS; n++) begin
          for (int p = 0; p < 2; p++) begin
            in_if.data[p][n].re = SYM_W'(sym_re[p][((sent-1)%BLOCKS)*SYMBOLS+n]);
            in_if.data[p][n].im = SYM_W'(sym_im[p][((sent-1)%BLOCKS)*SYMBOLS+n]);
          end
        end
        for (int m = 0; m < 2; m++) begin
          if (sent == da_target[m] - 6) begin
            map_if.valid  = 1'b1;
            map_if.target = seq_t'(da_target[m] - 1);
            for (int o = 0; o < 2; o++) begin
              map_if.pos[o] = POS_W'((da_pos[o] + (da_target[m] - da_target[0]) * SYMBOLS) % FRAME);
              map_if.hdr_sel[o] = da_sel[o][0];
            end
          end
        end
      end
      @(negedge clk);
      if (in_if.step) begin
        steps++;
        if (steps > LAT && steps - LAT <= BLOCKS) begin
          got_data[steps-LAT] = out_if.data;
          got_phase[steps-LAT] = out_if.foe_phase;
          got_ksb[steps-LAT] = out_if.ksb;
          got_sb[steps-LAT] = out_if.sb;
        end
        if (steps <= BLOCKS) begin
          got_freq[steps]   = int'(stat_if.foe_freq);
          got_loaded[steps] = stat_if.foe_loaded;
          got_clamp[steps]  = stat_if.foe_clamp;
          got_perr[steps]   = int'(stat_if.foe_perr);
        end
      end
    end
    @(posedge clk);
    #0.5 in_if.step = 1'b0;
    log_on = 1'b0;
    ctl_if.foe_run = 1'b1;
    check_da(name, banks, bank, kp, ki, hdr_avg);
    stop_from = 0;
    stop_to   = 0;
    if (offset * 65536.0 > real'(FREQ_LIMIT >>> 16)) begin
      // Beyond the range the load clips and sets foe_clamp
      int clamped;
      int top;
      clamped = 0;
      top = 0;
      for (int k = 1; k <= BLOCKS; k++) begin
        if (got_clamp[k]) clamped++;
        if (got_freq[k] == int'(FREQ_LIMIT >>> 16)) top++;
      end
      if (clamped == 0 || top == 0 || got_loaded[BLOCKS] != 1'b1) begin
        failed++;
        $display("%s: %0d blocks clamped, %0d at the limit, loaded %0d", name, clamped, top,
                 got_loaded[BLOCKS]);
      end else begin
        passed++;
      end
    end else if (settled - offset * 65536.0 > 8.0 || offset * 65536.0 - settled > 8.0 ||
                 got_loaded[BLOCKS] != 1'b1 || got_perr[BLOCKS] > 1200) begin
      failed++;
      $display("%s: loop settled at %0.1f, offset is %0.1f, pilot error %0d", name, settled,
               offset * 65536.0, got_perr[BLOCKS]);
    end else begin
      passed++;
    end
  endtask

  // ===========================================================================
  // Structure changes against a mapping
  // ===========================================================================
  // The first change of P and M keeps L and lands one superframe after the
  // mapping, in the header of both outputs, so the mapping is kept. The
  // second lengthens the superframe in the middle of the payload, which drops
  // the mapping until the next one is taken. Each commit is pending from six
  // blocks before its target to two after it, so the changes lie further apart.
  localparam int SHORT_PERIOD = 2 * PERIOD;
  localparam int SHORT_GROUPS = GROUPS / 2;
  localparam int LONG_GROUPS = GROUPS + 4;
  localparam int LONG_FRAME = HDR_LEN + PERIOD * LONG_GROUPS;

  task automatic run_structure(string name);
    bit        [1:0][PILOT_BITS-1:0] banks;
    map_plan_t                       maps          [       2];
    int                              change_at     [       2];
    int                              period_after  [       2];
    int                              groups_after  [       2];
    int                              period_of     [BLOCKS+1];
    int                              groups_of     [BLOCKS+1];
    int                              sent;
    int                              steps;
    int                              last;
    int                              lane0         [       2];
    int                              sel           [       2];
    int                              length_before;
    bit                              in_force;
    int                              bad;
    int                              kept;
    int                              dropped;

    for (int k = 0; k < PILOT_BITS; k += 32) begin
      banks[0][k+:32] = $urandom;
      banks[1][k+:32] = $urandom;
    end
    maps[0]                 = '{target: FILL + 20, pos: '{0, 8}, sel: '{0, 1}};
    change_at[0]            = maps[0].target + FRAME / SYMBOLS;
    period_after[0]         = SHORT_PERIOD;
    groups_after[0]         = SHORT_GROUPS;
    change_at[1]            = change_at[0] + 3 * FRAME / SYMBOLS / 2;
    period_after[1]         = PERIOD;
    groups_after[1]         = LONG_GROUPS;
    maps[1]                 = '{target: change_at[1] + 40, pos: '{96, 104}, sel: '{1, 0}};
    last                    = maps[1].target + 3 * LONG_FRAME / SYMBOLS;

    rst_n                   = 1'b0;
    cfg_if.cfg              = '0;
    cfg_if.cfg.foe_kp_shift = 5'd2;
    cfg_if.cfg.foe_ki_shift = 5'd6;
    cfg_if.cfg.pilot_period = 8'(PERIOD);
    cfg_if.cfg.pilot_groups = 8'(GROUPS);
    cfg_if.cfg.pilot_bank   = 1'b0;
    cfg_if.pend             = 1'b0;
    cfg_if.smp_pend         = 1'b0;
    cfg_if.target           = '0;
    pilot_if.bank           = banks;
    map_if.valid            = 1'b0;
    map_if.target           = '0;
    map_if.pos              = '0;
    map_if.hdr_sel          = '0;
    in_if.step              = 1'b0;
    ctl_if.foe_run          = 1'b1;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;

    sent  = 0;
    steps = 0;
    while (sent < last) begin
      @(posedge clk);
      #0.5;
      if ($urandom_range(4) == 0) begin
        in_if.step = 1'b0;
      end else begin
        sent++;
        in_if.step    = 1'b1;
        in_if.sb      = '0;
        in_if.sb.seq  = seq_t'(sent - 1);
        in_if.sb.live = (sent > FILL);
        in_if.data    = '0;
        for (int m = 0; m < 2; m++) begin
          if (sent == maps[m].target - 6) begin
            map_if.valid  = 1'b1;
            map_if.target = seq_t'(maps[m].target - 1);
            for (int o = 0; o < 2; o++) begin
              map_if.pos[o]     = POS_W'(maps[m].pos[o]);
              map_if.hdr_sel[o] = maps[m].sel[o][0];
            end
          end
        end
        for (int c = 0; c < 2; c++) begin
          if (sent == change_at[c] - 6) begin
            cfg_if.cfg.pilot_period = 8'(period_after[c]);
            cfg_if.cfg.pilot_groups = 8'(groups_after[c]);
            cfg_if.pend             = 1'b1;
            cfg_if.target           = seq_t'(change_at[c] - 1);
          end
          if (sent == change_at[c] + 2) cfg_if.pend = 1'b0;
        end
      end
      @(negedge clk);
      if (in_if.step) begin
        steps++;
        if (steps > LAT) got_ksb[steps-LAT] = out_if.ksb;
      end
    end
    for (int k = 0; k < LAT; k++) begin
      @(posedge clk);
      #0.5 in_if.step = 1'b1;
      in_if.sb.seq = in_if.sb.seq + 1'b1;
      @(negedge clk);
      steps++;
      got_ksb[steps-LAT] = out_if.ksb;
    end
    @(posedge clk);
    #0.5 in_if.step = 1'b0;
    map_if.valid  = 1'b0;

    // Reference: lane 0 advances modulo the L of the block before
    bad           = 0;
    kept          = 0;
    dropped       = 0;
    in_force      = 1'b0;
    lane0         = '{0, 0};
    sel           = '{0, 0};
    length_before = FRAME;
    for (int b = 1; b <= last; b++) begin
      int period;
      int groups;
      int length;
      period = PERIOD;
      groups = GROUPS;
      for (int c = 0; c < 2; c++) begin
        if (b >= change_at[c]) begin
          period = period_after[c];
          groups = groups_after[c];
        end
      end
      length = HDR_LEN + period * groups;
      for (int o = 0; o < 2; o++) lane0[o] = (lane0[o] + SYMBOLS) % length_before;
      for (int m = 0; m < 2; m++) begin
        if (b == maps[m].target) begin
          in_force = 1'b1;
          lane0    = maps[m].pos;
          sel      = maps[m].sel;
        end
      end
      for (int c = 0; c < 2; c++) begin
        if (b == change_at[c] && in_force) begin
          if (lane0[0] < HDR_LEN && lane0[1] < HDR_LEN) kept++;
          else begin
            in_force = 1'b0;
            dropped++;
          end
        end
      end
      length_before = length;

      for (int o = 0; o < 2; o++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          ksb_t exp;
          int   j;
          exp = '{mark: MARK_DATA, known: 2'b00};
          j   = (lane0[o] + n) % length;
          if (in_force && j < HDR_LEN) begin
            exp.mark  = MARK_HEADER;
            exp.known = banks[0][2*HDR_LEN*sel[o]+2*j+:2];
          end else if (in_force && (j - HDR_LEN) % period == 0) begin
            exp.mark  = MARK_PILOT;
            exp.known = banks[0][4*HDR_LEN+2*MAX_PILOTS*sel[o]+2*((j-HDR_LEN)/period)+:2];
          end
          if (got_ksb[b][o][n] != exp) begin
            bad++;
            if (shown < 6) begin
              $display("%s block %0d output %0d lane %0d: mark %0d known %0d, expected %0d %0d",
                       name, b, o, n, got_ksb[b][o][n].mark, got_ksb[b][o][n].known, exp.mark,
                       exp.known);
              shown++;
            end
          end
        end
      end
    end
    if (bad == 0 && kept == 1 && dropped == 1) passed++;
    else failed++;
    $display("%s: %0d changes kept the mapping, %0d dropped it, %0d lane errors", name, kept,
             dropped, bad);
  endtask

  // ===========================================================================
  // Test list
  // ===========================================================================
  initial begin
    void'($urandom(32'd5511));
    log_fd           = $fopen("foe_log.txt", "w");
    ctl_if.state     = ACQ_TRACK;
    ctl_if.eq_run    = 1'b0;
    ctl_if.eq_init   = 1'b0;
    ctl_if.eq_kick   = KICK_NONE;
    ctl_if.err_mode  = ERR_CMA;
    ctl_if.foe_run   = 1'b1;
    ctl_if.frame_run = 1'b0;
    ctl_if.track     = 1'b0;
    ctl_if.nv        = '0;
    rst_n            = 1'b0;

    run(0.03, 200.0, 0.05, 2, 6, 0, BLOCKS + 1, 0, "offset_plus");
    run(-0.05, 120.0, 0.05, 2, 6, 1, BLOCKS + 1, 0, "offset_minus");
    run(0.0, 300.0, 0.05, 2, 6, 0, BLOCKS + 1, 0, "offset_zero");
    run(0.1, 250.0, 0.05, 2, 6, 1, 300, 0, "freeze");

    // Narrow loop at a low SNR, as programmed at the top level
    run(0.01, 200.0, 0.15, 6, 12, 0, BLOCKS + 1, 0, "narrow_noisy");
    run(-0.02, 200.0, 0.05, 10, 18, 1, BLOCKS + 1, 0, "reset_gains");

    // A restart of acquisition clears the loop, which acquires again
    run(0.04, 200.0, 0.05, 2, 6, 0, BLOCKS + 1, 1800, "restart");

    // The tag is set only once the loop word has pulled in, from reset and
    // after a restart, with the start-up gains of QPSK
    run(0.02, 200.0, 0.05, 10, 18, 0, BLOCKS + 1, 1200, "settle_rise");
    check_settling("settle_rise", 0.02, 1200);

    // Data-aided acquisition near 500 MHz at two samples per symbol
    da_pos = '{70, 5};
    da_sel = '{1, 0};
    run_da(0.0434, 1, 4.0, DA_KP, DA_KP + DA_KI_STEP, 0, 0, 0, 0, "da_16qam_plus");
    da_pos = '{100, 90};
    da_sel = '{0, 1};
    run_da(-0.0434, 1, 4.0, DA_KP, DA_KP + DA_KI_STEP, 1, 1, 0, 0, "da_16qam_minus_remap");
    da_pos = '{3, 20};
    da_sel = '{0, 0};
    run_da(0.021, 2, 3.0, DA_KP, DA_KP + DA_KI_STEP + 1, 0, 0, 0, 0, "da_64qam");

    // Coarse estimate over several headers, and a restart of acquisition
    // that clears the loop between two loads
    da_pos = '{40, 41};
    da_sel = '{1, 1};
    run_da(0.0434, 1, 4.0, DA_KP, DA_KP + DA_KI_STEP, 0, 0, 2, 1500, "da_16qam_avg4_stop");
    da_pos = '{12, 110};
    da_sel = '{0, 1};
    run_da(-0.03, 1, 4.0, DA_KP, DA_KP + DA_KI_STEP, 1, 1, 7, 0, "da_16qam_avg16_remap");

    // Beyond the detector range the load clips and sets foe_clamp
    da_pos = '{70, 5};
    da_sel = '{1, 0};
    run_da(0.07, 1, 4.0, DA_KP, DA_KP + DA_KI_STEP, 0, 0, 0, 0, "da_16qam_range");

    // P and M changed against a mapping, in the header and in the payload
    run_structure("structure_change");

    $fclose(log_fd);
    $display("TEST tb_foe: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_foe failed");
    $finish;
  end

endmodule
