// =============================================================================
// tb_cpr.sv : dl_cpr unit testbench, Viterbi-Viterbi and BPS
// =============================================================================

`timescale 1ns / 1ps

module tb_cpr
  import dl_pkg::*;
  import tb_cpr_model::*;
#(
    parameter bit LANE_RUNS = 1'b0
);

  localparam int LAT = LAT_CPR;
  localparam int FILL = LAT_MIMO + LAT_FOE;
  localparam int LA = CPR_LOOKAHEAD;
  localparam int LIVE = 50;
  localparam int CHECK = FILL + LIVE;
  localparam int BLOCKS = CHECK + LAT;
  localparam int LEN = BLOCKS * SYMBOLS;
  localparam real TURN = 2.0 * 3.14159265358979323846;

  // ===========================================================================
  // Clock, reset and unit
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  dl_ksym_if in_if ();
  dl_cpr_if out_if ();
  dl_cfg_if cfg_if ();
  dl_ctl_if ctl_if ();
  dl_sfs_if sfs_if ();

  assign out_if.step = in_if.step;

  dl_cpr u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (in_if),
      .out   (out_if),
      .cfg_if(cfg_if),
      .sfs   (sfs_if),
      .ctl   (ctl_if)
  );

  // ===========================================================================
  // Stimulus and captured output
  // ===========================================================================
  longint                                 sym_re            [       2]           [LEN];
  longint                                 sym_im            [       2]           [LEN];
  int                                     foe_phase         [     LEN];
  int                                     sent_quad         [       2]           [LEN];
  ksb_blk_t                               ksb_in            [BLOCKS+1];
  blk_sb_t                                sb_in             [BLOCKS+1];

  sym_blk_t                               got_r             [BLOCKS+1];
  logic     [1:0][SYMBOLS-1:0][DEC_W-1:0] got_dec           [BLOCKS+1];
  phase_t   [1:0][SYMBOLS-1:0]            got_theta         [BLOCKS+1];
  logic     [1:0][SYMBOLS-1:0]            got_jump          [BLOCKS+1];
  ksb_blk_t                               got_ksb           [BLOCKS+1];
  blk_sb_t                                got_sb            [BLOCKS+1];

  int                                     fmt_first = 0;
  int                                     fmt_second = 0;
  bit                                     bps_first = 1'b0;
  bit                                     bps_second = 1'b0;
  int                                     lead              [       2] = '{0, 0};

  int                                     log_fd;
  int                                     passed = 0;
  int                                     failed = 0;
  int                                     shown = 0;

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

  function automatic longint quantize(real value);
    longint q;
    q = longint'($floor(value + 0.5));
    return clip(q, SYM_W);
  endfunction

  // ---------------------------------------------------------------------------
  // Symbol streams: ramps, jumps, noise and saturation
  // ---------------------------------------------------------------------------
  // Marks first: one symbol in four is a header or pilot symbol
  function automatic bit known_at(int p, int i);
    mark_e mark;
    mark = ksb_in[i/SYMBOLS+1][p][i%SYMBOLS].mark;
    return mark == MARK_HEADER || mark == MARK_PILOT;
  endfunction

  task automatic make_stimulus(int scenario, int fmt);
    real amp;
    real rate;
    real noise;
    for (int b = 1; b <= BLOCKS; b++) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          ksb_in[b][p][n].known = 2'($urandom_range(3));
          unique case ($urandom_range(7))
            0:       ksb_in[b][p][n].mark = MARK_HEADER;
            1:       ksb_in[b][p][n].mark = MARK_PILOT;
            2:       ksb_in[b][p][n].mark = mark_e'(2'd3);
            default: ksb_in[b][p][n].mark = MARK_DATA;
          endcase
        end
      end
    end
    for (int p = 0; p < 2; p++) begin
      real phase;
      phase = uniform();
      amp   = 60.0 + 340.0 * uniform();
      rate  = (0.004 + 0.016 * uniform()) * ((uniform() < 0.5) ? -1.0 : 1.0);
      noise = 0.02 + 0.08 * uniform();
      if (scenario == 3) amp = 650.0 + 100.0 * uniform();
      for (int i = 0; i < LEN; i++) begin
        int  quad;
        real angle;
        quad = $urandom_range(3);
        sent_quad[p][i] = quad;
        unique case (scenario)
          0: phase = phase + rate;
          1: if ($urandom_range(19) == 0) phase = phase + 0.15 + 0.15 * uniform();
          default: phase = phase + 0.2 * rate * gauss();
        endcase
        angle = TURN * (phase + 0.125 + 0.25 * quad);
        if (fmt != 0 && known_at(p, i)) begin
          real size;
          size = 128.0 * (0.85 + 0.3 * amp / 400.0);
          angle = TURN * phase;
          sym_re[p][i] = quantize(
              size * ($cos(angle) * (1 - 2 * (quad % 2)) - $sin(angle) * (1 - 2 * (quad / 2))) +
              0.3 * noise * size * gauss());
          sym_im[p][i] = quantize(
              size * ($sin(angle) * (1 - 2 * (quad % 2)) + $cos(angle) * (1 - 2 * (quad / 2))) +
              0.3 * noise * size * gauss());
        end else if (scenario == 2) begin
          sym_re[p][i] = quantize(amp * gauss());
          sym_im[p][i] = quantize(amp * gauss());
        end else if (fmt != 0) begin
          real level_re;
          real level_im;
          real size;
          size = grid_step(fmt) * (0.85 + 0.3 * amp / 400.0);
          level_re = size * real'(2 * $urandom_range(grid_levels(fmt) - 1) - grid_levels(fmt) + 1);
          level_im = size * real'(2 * $urandom_range(grid_levels(fmt) - 1) - grid_levels(fmt) + 1);
          angle = TURN * phase;
          sym_re[p][i] = quantize(
              level_re * $cos(angle) - level_im * $sin(angle) + 0.3 * noise * size * gauss());
          sym_im[p][i] = quantize(
              level_re * $sin(angle) + level_im * $cos(angle) + 0.3 * noise * size * gauss());
        end else begin
          sym_re[p][i] = quantize(amp * ($cos(angle) + noise * gauss()));
          sym_im[p][i] = quantize(amp * ($sin(angle) + noise * gauss()));
        end
      end
    end
    for (int i = 0; i < LEN; i++) foe_phase[i] = $urandom_range(65535);
    for (int b = 1; b <= BLOCKS; b++) begin
      sb_in[b]      = blk_sb_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      sb_in[b].seq  = seq_t'(b - 1);
      sb_in[b].live = (b > FILL);
    end
  endtask

  // ===========================================================================
  // Expected output of every block from the model
  // ===========================================================================
  // Output p takes the committed format lead[p] symbols before the target
  // block, the block setting of cpr_bps at the target block.
  function automatic bit lane_new(int p, int i, int switch_block);
    return i + lead[p] >= (switch_block - 1) * SYMBOLS;
  endfunction

  function automatic int lane_fmt(int p, int i, int switch_block);
    return lane_new(p, i, switch_block) ? fmt_second : fmt_first;
  endfunction

  function automatic int half_of(int window);
    int h;
    h = (window & 127) >> 1;
    if (h < 4) h = 4;
    if (h > 32) h = 32;
    return h;
  endfunction

  task automatic check_run(int w_first, int w_second, int switch_block, string name);
    longint v_re       [2] [LEN];
    longint v_im       [2] [LEN];
    int     distance   [2] [LEN] [32];
    int     est        [2] [LEN];
    int     segment    [2] [LEN];
    int     last       [2];
    int     carry      [2];
    int     run_failed;
    int     jumps;
    int     agree      [2] [  4];
    run_failed = 0;
    jumps      = 0;
    agree      = '{default: 0};

    // Estimator and segment of every symbol, a segment starting where the
    // estimator or the grid of a live symbol changes
    for (int p = 0; p < 2; p++) begin
      int count;
      int before_est;
      int before_grid;
      count       = 0;
      before_est  = -1;
      before_grid = -1;
      for (int i = 0; i < LEN; i++) begin
        int fmt;
        int b;
        int grid;
        b        = i / SYMBOLS + 1;
        fmt      = lane_fmt(p, i, switch_block);
        grid     = (fmt == 1 || fmt == 2) ? fmt : 0;
        est[p][i] = (grid != 0 || ((b >= switch_block) ? bps_second : bps_first)) ? 1 : 0;
        if (b > FILL && (est[p][i] != before_est || grid != before_grid)) begin
          if (before_est >= 0) count++;
          before_est  = est[p][i];
          before_grid = grid;
        end
        segment[p][i] = count;
      end
    end

    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < LEN; i++) begin
        int   fmt;
        mark_e mark;
        fmt  = lane_fmt(p, i, switch_block);
        mark = ksb_in[i/SYMBOLS+1][p][i%SYMBOLS].mark;
        if (mark == MARK_HEADER || mark == MARK_PILOT) fmt = 0;
        if (i / SYMBOLS + 1 <= FILL) begin
          v_re[p][i] = 0;
          v_im[p][i] = 0;
          for (int t = 0; t < 32; t++) distance[p][i][t] = 0;
        end else begin
          fourth(sym_re[p][i], sym_im[p][i], v_re[p][i], v_im[p][i]);
          for (int t = 0; t < 32; t++)
          distance[p][i][t] = bps_distance(sym_re[p][i], sym_im[p][i], fmt, t);
        end
      end
      last[p]  = 0;
      carry[p] = 0;
    end

    for (int b = 1; b <= CHECK; b++) begin
      int h;
      int ok;
      bit bps_block;
      h         = half_of((b >= switch_block) ? w_second : w_first);
      bps_block = (b >= switch_block) ? bps_second : bps_first;
      ok        = 1;
      for (int p = 0; p < 2; p++) begin
        int count;
        int prev;
        count = carry[p];
        prev  = last[p];
        for (int n = 0; n < SYMBOLS; n++) begin
          int                 i;
          longint             sum_re;
          longint             sum_im;
          int                 angle;
          int                 raw;
          int                 gap;
          int                 delta;
          int                 phase;
          longint             xr;
          longint             xi;
          longint             rr;
          longint             ri;
          logic   [DEC_W-1:0] dec;
          int                 fmt;
          bit                 bps;
          i = (b - 1) * SYMBOLS + n;
          fmt = lane_fmt(p, i, switch_block);
          bps = (fmt == 1 || fmt == 2) || bps_block;
          sum_re = 0;
          sum_im = 0;
          for (int j = i - h; j < i + h; j++) begin
            if (j >= 0 && segment[p][j] == segment[p][i]) begin
              sum_re += v_re[p][j];
              sum_im += v_im[p][j];
            end
          end
          angle = vector_angle(sum_re, sum_im);
          raw   = (angle + 32768) & 65535;
          raw   = (raw >= 32768) ? raw - 65536 : raw;
          raw   = raw >>> 2;
          if (bps) begin
            longint best;
            int     best_index;
            best       = -1;
            best_index = 0;
            for (int t = 0; t < 32; t++) begin
              longint total;
              total = 0;
              for (int j = i - h; j < i + h; j++) begin
                if (j >= 0 && segment[p][j] == segment[p][i]) total += distance[p][j][t];
              end
              if (best < 0 || total < best) begin
                best       = total;
                best_index = t;
              end
            end
            raw = (best_index - 16) * 512;
          end
          gap   = raw - prev;
          delta = (gap >= 8192) ? -1 : (gap < -8192) ? 1 : 0;
          if (b > FILL && delta != 0) jumps++;
          count = (count + delta) & 3;
          prev  = raw;
          phase = (raw + 16384 * count) & 65535;
          xr    = (b <= FILL) ? 0 : sym_re[p][i];
          xi    = (b <= FILL) ? 0 : sym_im[p][i];
          derotate(xr, xi, phase, rr, ri);
          dec = {3'(level_index(ri, fmt)), 3'(level_index(rr, fmt))};
          if (b > FILL + 4 && fmt_first == 0 && fmt_second == 0) begin
            int got_quad;
            got_quad = (rr >= 0) ? ((ri >= 0) ? 0 : 3) : ((ri >= 0) ? 1 : 2);
            agree[p][(got_quad-sent_quad[p][i]+4)%4]++;
          end
          if (got_r[b][p][n].re != SYM_W'(rr) || got_r[b][p][n].im != SYM_W'(ri)) ok = 0;
          if (b > FILL) begin
            if (got_dec[b][p][n] != dec) ok = 0;
            if (got_theta[b][p][n] != phase_t'(foe_phase[i] + phase)) ok = 0;
            if (got_jump[b][p][n] != (delta != 0)) ok = 0;
          end
          if (ok == 0 && shown < 8) begin
            $display(
                "%s block %0d pol %0d lane %0d: r %0d %0d exp %0d %0d theta %0d exp %0d jump %0d exp %0d",
                name, b, p, n, got_r[b][p][n].re, got_r[b][p][n].im, rr, ri, got_theta[b][p][n],
                (foe_phase[i] + phase) & 65535, got_jump[b][p][n], delta != 0);
            shown++;
          end
        end
        if (b > FILL) begin
          carry[p] = count;
          last[p]  = prev;
        end
      end
      if (got_ksb[b] != ksb_in[b] || got_sb[b] != sb_in[b]) ok = 0;
      if (b > FILL) begin
        $fwrite(log_fd, "O %h %h %h %h %h %h\n", got_sb[b].seq, got_r[b], got_dec[b], got_theta[b],
                got_jump[b], got_ksb[b]);
      end
      if (ok != 0) passed++;
      else begin
        failed++;
        run_failed++;
      end
    end
    $display("%s: W %0d to %0d at block %0d, %0d quadrant jumps, %0d block errors", name, w_first,
             w_second, switch_block, jumps, run_failed);
    $display("  decisions by quarter-turn offset: X %p Y %p", agree[0], agree[1]);
  endtask

  // ===========================================================================
  // One run: reset, drive every block with random gaps, capture
  // ===========================================================================
  task automatic run(int w_first, int w_second, int switch_block, int scenario, int gaps,
                     string name);
    int sent;
    int steps;
    make_stimulus(scenario, fmt_first);
    $fwrite(log_fd, "X %s %0d %0d %0d %0d %0d %0d %0d", name, w_first, w_second, switch_block,
            fmt_first, fmt_second, bps_first, bps_second);
    for (int o = 0; o < 2; o++) begin
      sfs_if.start[o].back = SF_BACK_W'((lead[o] + SYMBOLS - 1) / SYMBOLS);
      sfs_if.start[o].lane = SF_LANE_W'((SYMBOLS - lead[o] % SYMBOLS) % SYMBOLS);
    end
    if (LANE_RUNS) begin
      $fwrite(log_fd, " %0d %0d %0d %0d %0d", switch_block - 1, sfs_if.start[0].back,
              sfs_if.start[0].lane, sfs_if.start[1].back, sfs_if.start[1].lane);
    end
    $fwrite(log_fd, "\n");

    rst_n                 = 1'b0;
    cfg_if.cfg            = '0;
    cfg_if.cfg.cpr_window = 7'(w_first);
    cfg_if.cfg.fmt        = fmt_e'(fmt_first);
    cfg_if.cfg.cpr_bps    = bps_first;
    cfg_if.pend           = 1'b0;
    cfg_if.smp_pend       = 1'b0;
    cfg_if.target         = '0;
    in_if.step            = 1'b0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    cfg_if.cfg.cpr_window = 7'(w_second);
    cfg_if.cfg.fmt        = fmt_e'(fmt_second);
    cfg_if.cfg.cpr_bps    = bps_second;
    cfg_if.pend           = (switch_block <= BLOCKS);
    cfg_if.target         = seq_t'(switch_block - 1);

    sent                  = 0;
    steps                 = 0;
    while (sent < BLOCKS) begin
      @(posedge clk);
      #0.5;
      if (gaps != 0 && $urandom_range(3) == 0) begin
        in_if.step = 1'b0;
      end else begin
        sent++;
        in_if.step = 1'b1;
        in_if.sb   = sb_in[sent];
        in_if.ksb  = ksb_in[sent];
        for (int n = 0; n < SYMBOLS; n++) begin
          in_if.foe_phase[n] = phase_t'(foe_phase[(sent-1)*SYMBOLS+n]);
          for (int p = 0; p < 2; p++) begin
            in_if.data[p][n].re = SYM_W'(sym_re[p][(sent-1)*SYMBOLS+n]);
            in_if.data[p][n].im = SYM_W'(sym_im[p][(sent-1)*SYMBOLS+n]);
          end
        end
        $fwrite(log_fd, "S %h %h %h %h\n", in_if.sb, in_if.data, in_if.ksb, in_if.foe_phase);
      end
      @(negedge clk);
      if (in_if.step) begin
        steps++;
        if (steps > LAT) begin
          got_r[steps-LAT]     = out_if.r;
          got_dec[steps-LAT]   = out_if.dec;
          got_theta[steps-LAT] = out_if.theta;
          got_jump[steps-LAT]  = out_if.jump;
          got_ksb[steps-LAT]   = out_if.ksb;
          got_sb[steps-LAT]    = out_if.sb;
        end
      end
    end
    @(posedge clk);
    #0.5 in_if.step = 1'b0;
    check_run(w_first, w_second, switch_block, name);
  endtask

  // ===========================================================================
  // Test list
  // ===========================================================================
  initial begin
    void'($urandom(32'd20261));
    log_fd           = $fopen("cpr_log.txt", "w");
    ctl_if.state     = ACQ_TRACK;
    ctl_if.eq_run    = 1'b0;
    ctl_if.eq_init   = 1'b0;
    ctl_if.eq_kick   = KICK_NONE;
    ctl_if.err_mode  = ERR_CMA;
    ctl_if.foe_run   = 1'b0;
    ctl_if.frame_run = 1'b0;
    ctl_if.track     = 1'b0;
    ctl_if.nv        = '0;
    rst_n            = 1'b0;
    if (LANE_RUNS) lane_runs();
    else block_runs();

    $fclose(log_fd);
    $display("TEST tb_cpr: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_cpr failed");
    $finish;
  end

  // ===========================================================================
  // Format changes at a lane inside a block for one output
  // ===========================================================================
  // The lead is the start of the earlier output before lane 0 of the target
  // block, up to 16 symbols, which is WAIT blocks in this build.
  task automatic lane_runs();
    int leads[6][2] = '{'{0, 16}, '{16, 0}, '{3, 0}, '{0, 6}, '{SYMBOLS, 0}, '{0, 1}};
    for (int k = 0; k < 6; k++) begin
      lead       = leads[k];
      fmt_first  = 0;
      fmt_second = 2;
      run(32, 32, FILL + 12 + k, k % 2, 1, $sformatf("lane_qpsk_to_64qam_%0d_%0d", lead[0], lead[1]
          ));
      fmt_first  = 2;
      fmt_second = 1;
      run(16, 24, FILL + 9, 0, 1, $sformatf("lane_64qam_to_16qam_%0d_%0d", lead[0], lead[1]));
      fmt_first  = 1;
      fmt_second = 0;
      run(24, 24, FILL + 15, 1, 0, $sformatf("lane_16qam_to_qpsk_%0d_%0d", lead[0], lead[1]));
    end
    lead       = '{0, 16};
    fmt_first  = 0;
    fmt_second = 0;
    bps_first  = 1'b0;
    bps_second = 1'b1;
    run(20, 20, FILL + 11, 0, 1, "lane_qpsk_vv_to_bps");
    bps_second = 1'b0;
  endtask

  task automatic block_runs();
    // Every even window, each stream kind
    for (int w = 8; w <= 64; w += 2) begin
      run(w, w, BLOCKS + 1, (w / 2) % 4, w % 4, $sformatf("window_%0d", w));
    end

    // Window changes at a named block
    run(8, 64, FILL + 15, 0, 1, "switch_8_64");
    run(64, 8, FILL + 20, 1, 1, "switch_64_8");
    run(30, 12, FILL + 7, 2, 0, "switch_30_12");
    run(20, 46, FILL + 1, 0, 1, "switch_first_live");

    // Settings outside the range are limited
    run(0, 0, BLOCKS + 1, 0, 1, "window_0");
    run(7, 7, BLOCKS + 1, 1, 1, "window_7");
    run(65, 65, BLOCKS + 1, 0, 0, "window_65");
    run(127, 127, BLOCKS + 1, 3, 1, "window_127");

    // Saturated symbols and long noise
    run(16, 16, BLOCKS + 1, 3, 1, "saturation");
    run(40, 40, BLOCKS + 1, 2, 1, "noise");

    // Blind phase search: every even window, ramps, jumps and noise
    for (int fmt = 1; fmt <= 2; fmt++) begin
      fmt_first  = fmt;
      fmt_second = fmt;
      for (int w = 8; w <= 64; w += 2) begin
        run(w, w, BLOCKS + 1, (w / 2) % 3, w % 4, $sformatf(
            "bps_%0dqam_window_%0d", (fmt == 1) ? 16 : 64, w));
      end
      run(12, 56, FILL + 9, 0, 1, $sformatf("bps_%0dqam_switch", (fmt == 1) ? 16 : 64));
      run(64, 64, BLOCKS + 1, 3, 1, $sformatf("bps_%0dqam_saturation", (fmt == 1) ? 16 : 64));
    end

    // Estimator and format changes at a named block
    fmt_first  = 0;
    fmt_second = 1;
    run(32, 32, FILL + 12, 1, 1, "qpsk_to_16qam");
    fmt_first  = 2;
    fmt_second = 0;
    run(24, 40, FILL + 17, 0, 1, "64qam_to_qpsk");
    fmt_first  = 1;
    fmt_second = 2;
    run(16, 16, FILL + 5, 1, 0, "16qam_to_64qam");

    // Blind phase search selected for QPSK
    fmt_first  = 0;
    fmt_second = 0;
    bps_first  = 1'b1;
    bps_second = 1'b1;
    run(32, 32, BLOCKS + 1, 0, 1, "qpsk_bps");
    run(8, 8, BLOCKS + 1, 1, 1, "qpsk_bps_jumps");
    bps_first = 1'b0;
    run(20, 20, FILL + 11, 0, 1, "qpsk_vv_to_bps");
    bps_second = 1'b0;
  endtask

endmodule
