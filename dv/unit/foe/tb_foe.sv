// =============================================================================
// tb_foe.sv : dl_foe smoke test, acquisition and known symbols
// =============================================================================

`timescale 1ns / 1ps

module tb_foe;
  import dl_pkg::*;
  import tb_cpr_model::*;

  localparam int LAT = LAT_FOE;
  localparam int FILL = LAT_MIMO;
  localparam int BLOCKS = 4400;
  localparam int LEN = BLOCKS * SYMBOLS;
  localparam int PERIOD = 16;
  localparam int GROUPS = 4;
  localparam int FRAME = HDR_LEN + PERIOD * GROUPS;
  localparam int DET_DELAY = 2;
  localparam int NCO_DELAY = 25;
  localparam int AVG_SHIFT = 4;
  localparam longint FINE_LIMIT[3] = '{5931642, 8388608, 11863283};
  localparam real TURN = 2.0 * 3.14159265358979323846;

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
  // Stimulus, mapping plan and captured output
  // ===========================================================================
  longint sym_re[2][LEN];
  longint sym_im[2][LEN];

  typedef struct {
    int target;
    int pos[2];
    int sel[2];
  } map_plan_t;

  map_plan_t               plan       [       2];

  sym_blk_t                got_data   [BLOCKS+1];
  phase_t    [SYMBOLS-1:0] got_phase  [BLOCKS+1];
  ksb_blk_t                got_ksb    [BLOCKS+1];
  blk_sb_t                 got_sb     [BLOCKS+1];
  int                      got_freq   [BLOCKS+1];

  real                     settled;
  int                      passed = 0;
  int                      failed = 0;
  int                      shown = 0;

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
    longint integ;
    longint word;
    longint updates;
    longint avg_re;
    longint avg_im;
    int     shift;
    int     phi;
    int     bad;
    longint limit;
    limit   = 8191 * 65536;
    integ   = 0;
    word    = 0;
    updates = 0;
    avg_re  = 0;
    avg_im  = 0;
    phi     = 0;
    bad     = 0;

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
      if (b > FILL && b < freeze_block) begin
        integ = (isum > limit) ? limit : (isum < -limit) ? -limit : isum;
        word  = (wsum > limit) ? limit : (wsum < -limit) ? -limit : wsum;
        updates++;
      end
      freq_after[b] = int'(word >>> 16);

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
  endtask

  // ===========================================================================
  // One run with two mappings
  // ===========================================================================
  task automatic run(real offset, real amp, real noise, int kp, int ki, int bank, int freeze_block,
                     string name);
    bit  [1:0][PILOT_BITS-1:0] banks;
    int                        sent;
    int                        steps;
    real                       tolerance;
    tolerance = (noise > 0.1) ? 0.05 * ((offset < 0.0) ? -offset : offset) * 65536.0 + 16.0 : 24.0;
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
        got_freq[steps] = int'(stat_if.foe_freq);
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
    check(name, banks, bank, freeze_block, kp, ki);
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
  // Test list
  // ===========================================================================
  initial begin
    void'($urandom(32'd5511));
    ctl_if.state     = ACQ_TRACK;
    ctl_if.eq_run    = 1'b0;
    ctl_if.eq_init   = 1'b0;
    ctl_if.err_mode  = ERR_CMA;
    ctl_if.foe_run   = 1'b1;
    ctl_if.frame_run = 1'b0;
    ctl_if.track     = 1'b0;
    ctl_if.nv        = '0;
    rst_n            = 1'b0;

    run(0.03, 200.0, 0.05, 2, 6, 0, BLOCKS + 1, "offset_plus");
    run(-0.05, 120.0, 0.05, 2, 6, 1, BLOCKS + 1, "offset_minus");
    run(0.0, 300.0, 0.05, 2, 6, 0, BLOCKS + 1, "offset_zero");
    run(0.1, 250.0, 0.05, 2, 6, 1, 300, "freeze");

    // Narrow loop at a low SNR, as programmed at the top level
    run(0.01, 200.0, 0.15, 6, 12, 0, BLOCKS + 1, "narrow_noisy");
    run(-0.02, 200.0, 0.05, 10, 18, 1, BLOCKS + 1, "reset_gains");

    $display("TEST tb_foe: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_foe failed");
    $finish;
  end

endmodule
