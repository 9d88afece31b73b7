// =============================================================================
// tb_eq.sv : equalizer loop testbench, mimo to err to grad
// =============================================================================

`timescale 1ns / 1ps

module tb_eq;
  import dl_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int CARRIER_LAT = LAT_FOE + LAT_CPR;
  localparam int CENTRE = MAX_TAPS / 2;
  localparam bit FULL = MAX_TAPS > 8;
  localparam int STREAM_LEN = FULL ? 1 << 18 : 1 << 17;
  localparam int AMPLITUDE = 100;

  // ===========================================================================
  // Clock, reset and links
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1.389 clk = ~clk;

  dl_blk_if blk_link ();
  dl_sym_if sym_link ();
  dl_cpr_if cpr_link ();
  dl_err_if err_link ();
  dl_coef_if coef_link ();
  dl_shift_if shift_link ();
  dl_tap_if tap_link ();
  dl_cfg_if cfg_link ();
  dl_ctl_if ctl_link ();
  dl_stat_if stat_link ();
  dl_sfs_if sfs_link ();

  // No superframe start in this bench, both outputs start at lane 0
  assign sfs_link.start = '0;

  logic step;

  assign blk_link.step = step;
  assign sym_link.step = step;
  assign cpr_link.step = step;
  assign err_link.step = step;

  // ===========================================================================
  // Units under test
  // ===========================================================================
  dl_mimo u_mimo (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (blk_link),
      .coef  (coef_link),
      .out   (sym_link),
      .cfg_if(cfg_link)
  );

  dl_err u_err (
      .clk   (clk),
      .rst_n (rst_n),
      .cpr   (cpr_link),
      .err   (err_link),
      .cfg_if(cfg_link),
      .sfs   (sfs_link),
      .ctl   (ctl_link)
  );

  dl_grad u_grad (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (blk_link),
      .err   (err_link),
      .coef  (coef_link),
      .shift (shift_link),
      .tap   (tap_link),
      .cfg_if(cfg_link),
      .ctl   (ctl_link),
      .stat  (stat_link)
  );

  // ===========================================================================
  // Carrier stand-in: fixed delay, zero phase
  // ===========================================================================
  blk_sb_t  carrier_sb  [CARRIER_LAT];
  sym_blk_t carrier_data[CARRIER_LAT];

  always_ff @(posedge clk) begin
    if (step) begin
      carrier_sb[0]   <= sym_link.sb;
      carrier_data[0] <= sym_link.data;
      for (int k = 1; k < CARRIER_LAT; k++) begin
        carrier_sb[k]   <= carrier_sb[k-1];
        carrier_data[k] <= carrier_data[k-1];
      end
    end
  end

  assign cpr_link.sb = carrier_sb[CARRIER_LAT-1];
  assign cpr_link.r  = carrier_data[CARRIER_LAT-1];
  phase_t [1:0][SYMBOLS-1:0] theta;

  assign cpr_link.theta = theta;
  assign cpr_link.dec   = '0;
  assign cpr_link.jump  = '0;
  assign cpr_link.ksb   = '0;

  // ===========================================================================
  // Sample stream
  // ===========================================================================
  smp_t stream[2][STREAM_LEN];

  function automatic logic signed [SMP_W-1:0] clip(input int value);
    if (value > 511) return 10'sd511;
    if (value < -512) return -10'sd512;
    return SMP_W'(value);
  endfunction

  // QPSK at T/2 through a fixed polarization rotation, crude midpoints, noise
  task automatic make_stream(input int noise);
    int sym_re [2];
    int sym_im [2];
    int prev_re[2];
    int prev_im[2];
    int mix_re [2];
    int mix_im [2];
    prev_re = '{0, 0};
    prev_im = '{0, 0};
    for (int k = 0; k < STREAM_LEN / 2; k++) begin
      for (int p = 0; p < 2; p++) begin
        sym_re[p] = ($urandom_range(1) != 0) ? AMPLITUDE : -AMPLITUDE;
        sym_im[p] = ($urandom_range(1) != 0) ? AMPLITUDE : -AMPLITUDE;
      end
      mix_re[0] = (225 * sym_re[0] - 123 * sym_re[1]) / 256;
      mix_im[0] = (225 * sym_im[0] - 123 * sym_im[1]) / 256;
      mix_re[1] = (123 * sym_re[0] + 225 * sym_re[1]) / 256;
      mix_im[1] = (123 * sym_im[0] + 225 * sym_im[1]) / 256;
      for (int p = 0; p < 2; p++) begin
        stream[p][2*k].re = clip(mix_re[p] + int'($urandom_range(2 * noise)) - noise);
        stream[p][2*k].im = clip(mix_im[p] + int'($urandom_range(2 * noise)) - noise);
        if (k > 0) begin
          stream[p][2*k-1].re = clip((prev_re[p] + mix_re[p]) / 2);
          stream[p][2*k-1].im = clip((prev_im[p] + mix_im[p]) / 2);
        end
        prev_re[p] = mix_re[p];
        prev_im[p] = mix_im[p];
      end
    end
    stream[0][STREAM_LEN-1] = '0;
    stream[1][STREAM_LEN-1] = '0;
  endtask

  // ===========================================================================
  // Gearbox stand-in
  // ===========================================================================
  int     position;
  seq_t   block_seq;
  logic   eq_pending;
  seq_t   eq_target;
  shift_e eq_dir;
  int     frame_drop_at;
  int     frame_repeat_at;
  int     reject_index;
  int     request_count;
  int     landing_count;
  int     accepted_count;
  int     rejected_count;
  int     segment_length;
  int     block_position;

  task automatic form_block(output blk_sb_t sb, output smp_blk_t data);
    shift_e shift;
    logic   taps;
    shift = SHIFT_NONE;
    taps  = 1'b0;
    if (eq_pending && block_seq == eq_target) begin
      shift      = eq_dir;
      taps       = 1'b1;
      eq_pending = 1'b0;
      landing_count++;
    end else if (int'(block_seq) == frame_drop_at) begin
      shift = SHIFT_DROP;
    end else if (int'(block_seq) == frame_repeat_at) begin
      shift = SHIFT_REPEAT;
    end
    sb            = '0;
    sb.live       = 1'b1;
    sb.seq        = block_seq;
    sb.shift      = shift;
    sb.shift_taps = taps;
    if (shift == SHIFT_DROP) begin
      for (int p = 0; p < 2; p++) begin
        sb.dropped[p][0] = stream[p][position];
        sb.dropped[p][1] = stream[p][position+1];
      end
      position += 2;
    end else if (shift == SHIFT_REPEAT) begin
      position -= 2;
    end
    block_position = position;
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < LANES; l++) data[p][l] = stream[p][position+l];
    end
    position += LANES;
    block_seq++;
  endtask

  // Accept each request a few cycles later, reject the chosen one
  int   handshake_wait;
  logic handshake_busy;

  always @(negedge clk) begin
    shift_link.done   <= 1'b0;
    shift_link.reject <= 1'b0;
    if (!rst_n) begin
      handshake_busy <= 1'b0;
    end else if (shift_link.req && !handshake_busy) begin
      handshake_busy <= 1'b1;
      handshake_wait <= 3;
    end else if (handshake_busy && handshake_wait > 0) begin
      handshake_wait <= handshake_wait - 1;
    end else if (handshake_busy) begin
      request_count++;
      if (request_count == reject_index) begin
        shift_link.reject <= 1'b1;
        rejected_count++;
      end else begin
        shift_link.done <= 1'b1;
        if (int'(shift_link.target) < segment_length) accepted_count++;
        eq_pending = 1'b1;
        eq_target  = shift_link.target;
        eq_dir     = shift_link.dir;
      end
      handshake_busy <= 1'b0;
    end
  end

  // ===========================================================================
  // Log for the model
  // ===========================================================================
  int log_file;
  int step_index;

  task automatic log_step();
    $fwrite(log_file, "S %0d %h %0d %0d %h %h ", step_index, blk_link.sb.seq, blk_link.sb.shift,
            blk_link.sb.shift_taps, blk_link.sb.dropped, blk_link.data);
    $fwrite(log_file, "%0d %0d %0d %h %0d %h %h ", ctl_link.eq_run, ctl_link.eq_init,
            tap_link.snap_req, tap_link.snap_target, tap_link.load_req, tap_link.load_target,
            tap_link.load_taps);
    $fwrite(log_file, "%h %h %h %0d %h ", block_position, sym_link.sb.seq, sym_link.data,
            err_link.valid, err_link.seq);
    $fwrite(log_file, "%h %0d %h %h %h %h\n", err_link.e, coef_link.load, coef_link.tag,
            coef_link.taps, coef_link.active, theta);
  endtask

  always @(posedge clk) begin
    if (rst_n && shift_link.req && $rose(shift_link.req)) begin
      $fwrite(log_file, "R %0d %h %0d\n", step_index, shift_link.target, shift_link.dir);
    end
    if (rst_n && tap_link.snap_done) begin
      $fwrite(log_file, "N %0d %h %h\n", step_index, tap_link.snap_seq, tap_link.snap_taps);
    end
    if (rst_n && tap_link.load_done) $fwrite(log_file, "L %0d\n", step_index);
    if (rst_n && stat_link.cent_shift) $fwrite(log_file, "C %0d\n", step_index);
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================
  cfg_t base_cfg;

  function automatic cfg_t equalizer_cfg(input int taps, input int samp, input int mu,
                                         input int leak_en, input int leak_shift, input int freeze,
                                         input int centroid);
    cfg_t cfg;
    cfg                  = '0;
    cfg.num_taps         = 5'(taps);
    cfg.num_samp         = 6'(samp);
    cfg.mu_shift         = 5'(mu);
    cfg.leak_en          = 1'(leak_en);
    cfg.leak_shift       = 5'(leak_shift);
    cfg.eq_freeze        = 1'(freeze);
    cfg.cma_radius       = 12'(2 * AMPLITUDE * AMPLITUDE / 64);
    cfg.centroid_en      = 1'(centroid);
    cfg.centroid_thresh  = 16'd200;
    cfg.centroid_persist = 8'd16;
    return cfg;
  endfunction

  task automatic log_cfg(input string kind, input int target, input cfg_t cfg);
    $fwrite(log_file, "%s %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", kind, target,
            cfg.num_taps, cfg.num_samp, cfg.mu_shift, cfg.leak_en, cfg.leak_shift, cfg.eq_freeze,
            cfg.cma_radius, cfg.centroid_en, cfg.centroid_thresh, cfg.centroid_persist);
  endtask

  // ===========================================================================
  // Segment schedule
  // ===========================================================================
  typedef struct {
    int   length;
    int   noise;
    cfg_t cfg;
    int   run_from;
    int   run_off_from;
    int   run_off_to;
    int   init_at;
    int   commit_at[2];
    int   commit_target[2];
    cfg_t commit_cfg[2];
    int   snap_at[3];
    int   load_at;
    int   load_kind;
    int   drop_at;
    int   repeat_at;
    int   reject;
    int   gap_percent;
    int   spin;
  } segment_t;

  taps_t load_bank;

  function automatic taps_t make_load(input int kind);
    taps_t bank;
    bank = '0;
    if (kind == 0) begin
      bank[0][0][CENTRE].re = 10'sd230;
      bank[1][1][CENTRE].re = 10'sd230;
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) begin
          for (int m = CENTRE - 2; m <= CENTRE + 2; m++) begin
            bank[i][j][m].re = bank[i][j][m].re + 10'(int'($urandom_range(40)) - 20);
            bank[i][j][m].im = bank[i][j][m].im + 10'(int'($urandom_range(40)) - 20);
          end
        end
      end
    end else if (kind == 2) begin
      // Gain near two, so the outputs reach both rails
      bank[0][0][CENTRE].re = 10'sd500;
      bank[1][1][CENTRE].re = 10'sd500;
    end else begin
      // Energy behind the centre, so every landing moves it across
      for (int i = 0; i < 2; i++) begin
        bank[i][i][CENTRE+3].re   = 10'sd200;
        bank[i][i][CENTRE+2].re   = 10'sd60;
        bank[i][i][CENTRE+2].im   = -10'sd30;
        bank[i][1-i][CENTRE+3].im = 10'sd25;
      end
    end
    return bank;
  endfunction

  always @(posedge clk) begin
    if (tap_link.snap_done) tap_link.snap_req = 1'b0;
    if (tap_link.load_done) tap_link.load_req = 1'b0;
  end

  task automatic run_segment(input segment_t seg);
    blk_sb_t  sb;
    smp_blk_t data;

    make_stream(seg.noise);
    position           = 8;
    block_seq          = '0;
    eq_pending         = 1'b0;
    frame_drop_at      = seg.drop_at;
    frame_repeat_at    = seg.repeat_at;
    reject_index       = seg.reject;
    request_count      = 0;
    landing_count      = 0;
    accepted_count     = 0;
    rejected_count     = 0;
    segment_length     = seg.length;
    load_bank          = make_load(seg.load_kind);

    cfg_link.cfg       = seg.cfg;
    cfg_link.pend      = 1'b0;
    cfg_link.smp_pend  = 1'b0;
    cfg_link.target    = '0;
    ctl_link.eq_run    = 1'b0;
    ctl_link.eq_init   = 1'b0;
    ctl_link.eq_kick   = KICK_NONE;
    ctl_link.err_mode  = ERR_CMA;
    tap_link.snap_req  = 1'b0;
    tap_link.load_req  = 1'b0;
    tap_link.load_taps = load_bank;
    step               = 1'b0;
    rst_n              = 1'b0;
    $fwrite(log_file, "X %0d\n", seg.length);
    log_cfg("G", 0, seg.cfg);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (step_index = 0; step_index < seg.length; step_index++) begin
      @(negedge clk);
      while ($urandom_range(
          99
      ) < seg.gap_percent) begin
        step = 1'b0;
        @(negedge clk);
      end

      form_block(sb, data);
      blk_link.sb = sb;
      blk_link.data = data;
      step = 1'b1;

      // Random carrier phase exercises the rotation of dl_err
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) theta[i][n] = (seg.spin != 0) ? phase_t'($urandom) : '0;
      end

      ctl_link.eq_run = (step_index >= seg.run_from) &&
          !(step_index >= seg.run_off_from && step_index < seg.run_off_to);
      ctl_link.eq_init = (step_index == seg.init_at);

      for (int c = 0; c < 2; c++) begin
        if (step_index == seg.commit_at[c]) begin
          cfg_link.cfg    = seg.commit_cfg[c];
          cfg_link.pend   = 1'b1;
          cfg_link.target = seq_t'(seg.commit_target[c]);
          log_cfg("G", seg.commit_target[c], seg.commit_cfg[c]);
        end
        if (step_index == seg.commit_target[c] + UPD_DELAY + 16) cfg_link.pend = 1'b0;
      end

      // Requests 40 blocks ahead, or with the first block for an early target
      for (int s = 0; s < 3; s++) begin
        if (seg.snap_at[s] >= 0 && step_index == ((seg.snap_at[s] > 40) ? seg.snap_at[s] - 40 : 0))
        begin
          tap_link.snap_req    = 1'b1;
          tap_link.snap_target = seq_t'(seg.snap_at[s]);
        end
      end

      if (seg.load_at >= 0 && step_index == ((seg.load_at > 40) ? seg.load_at - 40 : 0)) begin
        tap_link.load_req    = 1'b1;
        tap_link.load_target = seq_t'(seg.load_at);
      end

      @(posedge clk);
      log_step();
    end

    @(negedge clk);
    step = 1'b0;
  endtask

  // ===========================================================================
  // Checks of the testbench itself
  // ===========================================================================
  int passed = 0;
  int failed = 0;

  task automatic check(input string what, input logic ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  string    outdir;
  segment_t seg;
  int       shifts_seen;
  int       loads_seen;

  always @(posedge clk) begin
    if (rst_n && tap_link.load_done) loads_seen++;
  end

  always @(posedge clk) begin
    if (rst_n && stat_link.cent_shift) shifts_seen++;
  end

  // Outputs on the negative real rail with a small imaginary part
  int rail_seen;

  always @(posedge clk) begin
    if (rst_n && step) begin
      for (int i = 0; i < 2; i++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          if (sym_link.data[i][n].re == -10'sd512 && sym_link.data[i][n].im > -10'sd100 &&
              sym_link.data[i][n].im < 10'sd100)
            rail_seen++;
        end
      end
    end
  end

  initial begin
    if (!$value$plusargs("outdir=%s", outdir)) outdir = ".";
    log_file = $fopen({outdir, "/eq_log.txt"}, "w");
    void'($urandom(7));
    $fwrite(log_file, "P %0d %0d %0d %0d %0d %0d %0d %0d\n", LANES, MAX_TAPS, UPD_DELAY, LEAD_K,
            LAT_MIMO, CARRIER_LAT, LAT_ERR, LAT_GRAD);

    // Adaptation with tap load, snapshots and frame shifts
    seg               = '{default: 0};
    seg.length        = 1600;
    seg.noise         = 6;
    seg.cfg           = equalizer_cfg(MAX_TAPS, FULL ? 8 : 4, 12, 0, 0, 0, 0);
    seg.run_from      = 150;
    seg.run_off_from  = 1 << 30;
    seg.init_at       = 148;
    seg.commit_at     = '{-1, -1};
    seg.commit_target = '{-1000, -1000};
    seg.snap_at       = '{400, 850, 1500};
    seg.load_at       = 1100;
    seg.drop_at       = 700;
    seg.repeat_at     = 950;
    seg.reject        = 0;
    seg.gap_percent   = 25;
    run_segment(seg);
    check("no requests with centroid off", request_count == 0);

    // Leakage, step changes and freeze by commit
    seg               = '{default: 0};
    seg.length        = 1500;
    seg.noise         = 12;
    seg.cfg           = equalizer_cfg(FULL ? 12 : 8, FULL ? 13 : 4, FULL ? 14 : 12, 1, 10, 0, 0);
    seg.run_from      = 120;
    seg.run_off_from  = 300;
    seg.run_off_to    = 360;
    seg.init_at       = 119;
    seg.commit_at     = '{450, 850};
    seg.commit_target = '{520, 920};
    seg.commit_cfg[0] = equalizer_cfg(FULL ? 20 : 8, FULL ? 32 : 4, 11, 0, 0, 1, 0);
    seg.commit_cfg[1] = equalizer_cfg(FULL ? 16 : 8, FULL ? 7 : 4, FULL ? 11 : 8, 1, 6, 0, 0);
    seg.snap_at       = '{700, 1000, 1400};
    seg.load_at       = 1200;
    seg.drop_at       = -1000;
    seg.repeat_at     = -1000;
    seg.gap_percent   = 10;
    run_segment(seg);

    // Sustained imbalance with frozen taps, one request rejected
    seg               = '{default: 0};
    seg.length        = 2600;
    seg.noise         = 0;
    seg.cfg           = equalizer_cfg(8, FULL ? 8 : 4, 10, 0, 0, 1, 1);
    seg.run_from      = 100;
    seg.run_off_from  = 1 << 30;
    seg.init_at       = -1;
    seg.commit_at     = '{-1, -1};
    seg.commit_target = '{-1000, -1000};
    seg.snap_at       = '{300, 1200, 2500};
    seg.load_at       = 150;
    seg.load_kind     = 1;
    seg.drop_at       = -1000;
    seg.repeat_at     = -1000;
    seg.reject        = 4;
    seg.gap_percent   = 15;
    shifts_seen       = 0;
    run_segment(seg);
    check("several centroid requests", request_count >= 8);
    check("one landing per accepted request", landing_count == accepted_count);
    check("one request rejected", rejected_count == 1);
    check("cent_shift per landing", shifts_seen == landing_count);

    // Fine steps, strong leakage, no gaps
    seg               = '{default: 0};
    seg.length        = 900;
    seg.noise         = 20;
    seg.cfg           = equalizer_cfg(MAX_TAPS, FULL ? 5 : 4, 15, 0, 0, 0, 0);
    seg.run_from      = 110;
    seg.run_off_from  = 1 << 30;
    seg.init_at       = 105;
    seg.commit_at     = '{300, -1};
    seg.commit_target = '{400, -1000};
    seg.commit_cfg[0] = equalizer_cfg(MAX_TAPS, FULL ? 31 : 4, 16, 1, 4, 0, 0);
    seg.snap_at       = '{200, 500, 800};
    seg.load_at       = -1000;
    seg.drop_at       = 600;
    seg.repeat_at     = 610;
    seg.gap_percent   = 0;
    seg.spin          = 1;
    run_segment(seg);
    check("no requests with centroid off", request_count == 0);

    // Centroid requests while adapting, so updates are discarded around landings
    seg = '{default: 0};
    seg.length = 1800;
    seg.noise = 8;
    seg.cfg = equalizer_cfg(MAX_TAPS, FULL ? 8 : 4, FULL ? 13 : 12, 0, 0, 0, 1);
    seg.cfg.centroid_thresh = 16'd0;
    seg.cfg.centroid_persist = 8'd4;
    seg.run_from = 110;
    seg.run_off_from = 1 << 30;
    seg.init_at = 105;
    seg.commit_at = '{700, -1};
    seg.commit_target = '{770, -1000};
    seg.commit_cfg[0] = seg.cfg;
    seg.commit_cfg[0].centroid_persist = 8'd0;
    seg.snap_at = '{600, 1000, 1700};
    seg.load_at = 1300;
    seg.drop_at = -1000;
    seg.repeat_at = -1000;
    seg.gap_percent = 20;
    run_segment(seg);
    check("centroid requests while adapting", request_count >= 3);

    // Overdriven input with frozen taps, so dl_err sees saturated outputs
    seg               = '{default: 0};
    seg.length        = 700;
    seg.noise         = 400;
    seg.cfg           = equalizer_cfg(FULL ? 12 : 8, FULL ? 16 : 4, 13, 0, 0, 1, 0);
    seg.run_from      = 100;
    seg.run_off_from  = 1 << 30;
    seg.init_at       = -1;
    seg.commit_at     = '{-1, -1};
    seg.commit_target = '{-1000, -1000};
    seg.snap_at       = '{300, 500, 650};
    seg.load_at       = 150;
    seg.load_kind     = 2;
    seg.drop_at       = 400;
    seg.repeat_at     = -1000;
    seg.gap_percent   = 5;
    rail_seen         = 0;
    run_segment(seg);
    check("outputs at the negative rail", rail_seen > 20);

    // Loads inside the first D blocks after reset, requested with the first
    // block, one well before D and one at D
    for (int k = 0; k < 2; k++) begin
      seg               = '{default: 0};
      seg.length        = 400;
      seg.noise         = 6;
      seg.cfg           = equalizer_cfg(MAX_TAPS, FULL ? 8 : 4, 12, 0, 0, 0, 0);
      seg.run_from      = 150;
      seg.run_off_from  = 1 << 30;
      seg.init_at       = -1;
      seg.commit_at     = '{-1, -1};
      seg.commit_target = '{-1000, -1000};
      seg.load_at       = (k == 0) ? 20 : UPD_DELAY;
      seg.snap_at       = '{seg.load_at - 1, seg.load_at + 60, 350};
      seg.drop_at       = -1000;
      seg.repeat_at     = -1000;
      seg.gap_percent   = 0;
      loads_seen        = 0;
      run_segment(seg);
      check($sformatf("early load at %0d made once", seg.load_at), loads_seen == 1);
    end

    $fclose(log_file);
    $display("TEST tb_eq: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_eq failed");
    $finish;
  end

endmodule
