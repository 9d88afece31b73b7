// =============================================================================
// tb_err.sv : dl_err unit testbench for CMA, RDE and DD-LMS
// =============================================================================

`timescale 1ns / 1ps

module tb_err
  import dl_pkg::*;
#(
    parameter bit LANE_RUNS = 1'b0
);

  localparam int BLOCKS = 400;
  localparam real TURN = 2.0 * 3.14159265358979323846;

  // ===========================================================================
  // Clock, reset and unit
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  dl_cpr_if cpr_if ();
  dl_err_if err_if ();
  dl_cfg_if cfg_if ();
  dl_ctl_if ctl_if ();
  dl_sfs_if sfs_if ();

  assign err_if.step = cpr_if.step;

  dl_err u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cpr   (cpr_if),
      .err   (err_if),
      .cfg_if(cfg_if),
      .sfs   (sfs_if),
      .ctl   (ctl_if)
  );

  // ===========================================================================
  // Stimulus, settings per block and captured errors
  // ===========================================================================
  sym_blk_t                               r_in       [BLOCKS+1];
  logic     [1:0][SYMBOLS-1:0][DEC_W-1:0] dec_in     [BLOCKS+1];
  ksb_blk_t                               ksb_in     [BLOCKS+1];
  phase_t   [1:0][SYMBOLS-1:0]            theta_in   [BLOCKS+1];
  int                                     ctl_mode   [BLOCKS+1];
  bit                                     track_in   [BLOCKS+1];
  bit                                     run_in     [BLOCKS+1];
  err_t     [1:0][SYMBOLS-1:0]            got_e      [BLOCKS+1];
  bit                                     got_valid  [BLOCKS+1];
  seq_t                                   got_seq    [BLOCKS+1];
  int                                     mode_count [       3];
  int                                     lead       [       2] = '{0, 0};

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

  function automatic longint clip(longint value, int width);
    longint top;
    top = (longint'(1) <<< (width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  // ===========================================================================
  // Reference error from the specification
  // ===========================================================================
  // Levels at the reference power 32768, rounded, and thresholds at the mean
  // of neighbouring levels rounded up
  function automatic int grid_levels(int fmt);
    return (fmt == 1) ? 4 : (fmt == 2) ? 8 : 2;
  endfunction

  function automatic real grid_step(int fmt);
    return (fmt == 1) ? $sqrt(32768.0 / 10.0) : (fmt == 2) ? $sqrt(32768.0 / 42.0) : 128.0;
  endfunction

  function automatic longint grid_level(int fmt, int index);
    return longint'($floor(real'(2 * index - grid_levels(fmt) + 1) * grid_step(fmt) + 0.5));
  endfunction

  function automatic int level_index(longint value, int fmt);
    int index;
    index = 0;
    for (int k = 1; k < grid_levels(fmt); k++) begin
      longint sum;
      sum = grid_level(fmt, k - 1) + grid_level(fmt, k);
      if (value >= ((sum >= 0) ? (sum + 1) / 2 : -((-sum) / 2))) index = k;
    end
    return index;
  endfunction

  function automatic longint quarter_sine(int k);
    return longint'($floor(256.0 * $sin(TURN * k / 256.0) + 0.5));
  endfunction

  function automatic longint sine(int k);
    k = k & 255;
    unique case (k / 64)
      0: return quarter_sine(k % 64);
      1: return quarter_sine(64 - k % 64);
      2: return -quarter_sine(k % 64);
      default: return -quarter_sine(64 - k % 64);
    endcase
  endfunction

  // Rings n G^2 / 64 rounded, thresholds at the squared mean ideal amplitude
  // of neighbouring rings rounded up
  function automatic longint ring_radius(longint q, int fmt);
    int     norms_16[3] = '{2, 10, 18};
    int     norms_64[9] = '{2, 10, 18, 26, 34, 50, 58, 74, 98};
    int     count;
    real    unit;
    longint radius;
    count = (fmt == 1) ? 3 : 9;
    unit  = grid_step(fmt) * grid_step(fmt) / 64.0;
    if (fmt != 1 && fmt != 2) return 512;
    for (int j = 0; j < count; j++) begin
      real ring;
      real below;
      real thresh;
      ring = unit * ((fmt == 1) ? norms_16[j] : norms_64[j]);
      if (j == 0) begin
        thresh = 0.0;
      end else begin
        below  = unit * ((fmt == 1) ? norms_16[j-1] : norms_64[j-1]);
        thresh = $ceil((($sqrt(below) + $sqrt(ring)) / 2.0) ** 2);
      end
      if (real'(q) >= thresh) radius = longint'($floor(ring + 0.5));
    end
    return radius;
  endfunction

  function automatic void reference(longint rr, longint ri, int dec, int theta, int mode, int fmt,
                                    int cma_radius, bit known, output longint er,
                                    output longint ei);
    longint ur;
    longint ui;
    longint c;
    longint s;
    longint vr;
    longint vi;
    int     k;
    if (mode == 3) mode = 0;
    if (fmt == 3) fmt = 0;
    if (mode == 2) begin
      int     levels;
      longint dr;
      longint di;
      levels = grid_levels(fmt);
      dr     = grid_level(fmt, (dec & 7) % levels);
      di     = grid_level(fmt, (dec >> 3) % levels);
      if (known) begin
        dr = (rr < 0) ? -128 : 128;
        di = (ri < 0) ? -128 : 128;
      end
      ur = (rr - dr) * 512;
      ui = (ri - di) * 512;
    end else begin
      longint q;
      longint radius;
      q      = (rr * rr + ri * ri) >> 6;
      radius = (mode == 1) ? (known ? 512 : ring_radius(q, fmt)) : cma_radius;
      ur     = rr * (q - radius);
      ui     = ri * (q - radius);
    end
    k  = ((theta + 128) >> 8) & 255;
    c  = sine(k + 64);
    s  = sine(k);
    vr = ur * c - ui * s;
    vi = ur * s + ui * c;
    er = clip((vr + (longint'(1) <<< 17)) >>> 18, ERR_W);
    ei = clip((vi + (longint'(1) <<< 17)) >>> 18, ERR_W);
  endfunction

  // ===========================================================================
  // Lanes that take the committed format and radius
  // ===========================================================================
  // Output p takes them lead[p] symbols before the target block.
  function automatic bit lane_new(int p, int b, int n, int switch_block);
    return (b - 1) * SYMBOLS + n + lead[p] >= (switch_block - 1) * SYMBOLS;
  endfunction

  // ===========================================================================
  // One run: settings before and after a committed block
  // ===========================================================================
  task automatic run(int fmt_first, int force_first, int mode_first, int fmt_second,
                     int force_second, int mode_second, int switch_block, int gaps, string name);
    int sent;
    int steps;
    int run_failed;
    int radius_first;
    int radius_second;
    radius_first  = 256 + $urandom_range(511);
    radius_second = 256 + $urandom_range(511);
    $fwrite(log_fd, "X %s %0d %0d %0d %0d %0d %0d %0d %0d %0d", name, fmt_first, force_first,
            mode_first, radius_first, fmt_second, force_second, mode_second, radius_second,
            switch_block);
    for (int o = 0; o < 2; o++) begin
      sfs_if.start[o].back = SF_BACK_W'((lead[o] + SYMBOLS - 1) / SYMBOLS);
      sfs_if.start[o].lane = SF_LANE_W'((SYMBOLS - lead[o] % SYMBOLS) % SYMBOLS);
    end
    if (LANE_RUNS) begin
      $fwrite(log_fd, " %0d %0d %0d %0d %0d", switch_block - 1, sfs_if.start[0].back,
              sfs_if.start[0].lane, sfs_if.start[1].back, sfs_if.start[1].lane);
    end
    $fwrite(log_fd, "\n");

    // Symbols near the grid of the lane's format, some far off
    for (int b = 1; b <= BLOCKS; b++) begin
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          longint rr;
          longint ri;
          int     levels;
          real    size;
          int     fmt;
          fmt = lane_new(p, b, n, switch_block) ? fmt_second : fmt_first;
          if (fmt == 3) fmt = 0;
          levels = grid_levels(fmt);
          size   = 0.8 + 0.4 * uniform();
          ksb_in[b][p][n].known = 2'($urandom_range(3));
          unique case ($urandom_range(7))
            0:       ksb_in[b][p][n].mark = MARK_HEADER;
            1:       ksb_in[b][p][n].mark = MARK_PILOT;
            2:       ksb_in[b][p][n].mark = mark_e'(2'd3);
            default: ksb_in[b][p][n].mark = MARK_DATA;
          endcase
          if (ksb_in[b][p][n].mark == MARK_HEADER || ksb_in[b][p][n].mark == MARK_PILOT) begin
            rr = clip(longint'(size * 128.0 * (1 - 2 * ksb_in[b][p][n].known[0]) + 12.0 * gauss()),
                      SYM_W);
            ri = clip(longint'(size * 128.0 * (1 - 2 * ksb_in[b][p][n].known[1]) + 12.0 * gauss()),
                      SYM_W);
          end else if ($urandom_range(9) == 0) begin
            rr = $urandom_range(1023) - 512;
            ri = $urandom_range(1023) - 512;
          end else begin
            rr = clip(
                longint'(size * grid_step(
                    fmt
                ) * (2 * $urandom_range(
                    levels - 1
                ) - levels + 1) + 12.0 * gauss()),
                SYM_W
            );
            ri = clip(
                longint'(size * grid_step(
                    fmt
                ) * (2 * $urandom_range(
                    levels - 1
                ) - levels + 1) + 12.0 * gauss()),
                SYM_W
            );
          end
          r_in[b][p][n].re  = SYM_W'(rr);
          r_in[b][p][n].im  = SYM_W'(ri);
          dec_in[b][p][n]   = {3'(level_index(ri, fmt)), 3'(level_index(rr, fmt))};
          theta_in[b][p][n] = phase_t'($urandom_range(65535));
        end
      end
      ctl_mode[b] = $urandom_range(3);
      track_in[b] = ($urandom_range(1) != 0);
      run_in[b]   = ($urandom_range(7) != 0);
    end

    rst_n                 = 1'b0;
    cfg_if.cfg            = '0;
    cfg_if.cfg.fmt        = fmt_e'(fmt_first);
    cfg_if.cfg.err_force  = 1'(force_first);
    cfg_if.cfg.err_mode   = err_mode_e'(mode_first);
    cfg_if.cfg.cma_radius = 12'(radius_first);
    cfg_if.pend           = 1'b0;
    cfg_if.smp_pend       = 1'b0;
    cfg_if.target         = '0;
    cpr_if.step           = 1'b0;
    cpr_if.sb             = '0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    cfg_if.cfg.fmt        = fmt_e'(fmt_second);
    cfg_if.cfg.err_force  = 1'(force_second);
    cfg_if.cfg.err_mode   = err_mode_e'(mode_second);
    cfg_if.cfg.cma_radius = 12'(radius_second);
    cfg_if.pend           = (switch_block <= BLOCKS);
    cfg_if.target         = seq_t'(switch_block - 1);

    sent                  = 0;
    steps                 = 0;
    while (sent < BLOCKS) begin
      @(posedge clk);
      #0.5;
      if (gaps != 0 && $urandom_range(3) == 0) begin
        cpr_if.step = 1'b0;
      end else begin
        sent++;
        cpr_if.step     = 1'b1;
        cpr_if.sb       = '0;
        cpr_if.sb.live  = 1'b1;
        cpr_if.sb.seq   = seq_t'(sent - 1);
        cpr_if.r        = r_in[sent];
        cpr_if.dec      = dec_in[sent];
        cpr_if.theta    = theta_in[sent];
        cpr_if.ksb      = ksb_in[sent];
        ctl_if.err_mode = err_mode_e'(ctl_mode[sent]);
        ctl_if.state    = track_in[sent] ? ACQ_TRACK : ACQ_FOE_DA;
        ctl_if.eq_run   = run_in[sent];
        $fwrite(log_fd, "S %h %h %h %h %0d %0d %0d %h\n", cpr_if.sb, cpr_if.r, cpr_if.dec,
                cpr_if.theta, ctl_mode[sent], run_in[sent], track_in[sent], cpr_if.ksb);
      end
      @(negedge clk);
      if (cpr_if.step) begin
        steps++;
        if (steps > LAT_ERR) begin
          got_e[steps-LAT_ERR]     = err_if.e;
          got_valid[steps-LAT_ERR] = err_if.valid;
          got_seq[steps-LAT_ERR]   = err_if.seq;
        end
      end
    end
    @(posedge clk);
    #0.5 cpr_if.step = 1'b0;

    // Compare every captured block
    run_failed = 0;
    for (int b = 1; b <= BLOCKS - LAT_ERR; b++) begin
      int fmt;
      int force_mode;
      int mode;
      int radius;
      int ok;
      force_mode = (b >= switch_block) ? force_second : force_first;
      ok = (got_seq[b] == seq_t'(b - 1)) && (got_valid[b] == run_in[b]);
      $fwrite(log_fd, "O %h %0d %h\n", got_seq[b], got_valid[b], got_e[b]);
      for (int p = 0; p < 2; p++) begin
        for (int n = 0; n < SYMBOLS; n++) begin
          longint er;
          longint ei;
          fmt    = lane_new(p, b, n, switch_block) ? fmt_second : fmt_first;
          radius = lane_new(p, b, n, switch_block) ? radius_second : radius_first;

          // Mode of the symbol from the format of its lane
          if (force_mode != 0) mode = (b >= switch_block) ? mode_second : mode_first;
          else if (fmt != 1 && fmt != 2) mode = 0;
          else if (track_in[b]) mode = 2;
          else mode = ctl_mode[b];
          mode_count[(mode==3)?0 : mode]++;
          reference(r_in[b][p][n].re, r_in[b][p][n].im, int'(dec_in[b][p][n]),
                    int'(theta_in[b][p][n]), mode, fmt, radius,
                    ksb_in[b][p][n].mark == MARK_HEADER || ksb_in[b][p][n].mark == MARK_PILOT, er,
                    ei);
          if (got_e[b][p][n].re != ERR_W'(er) || got_e[b][p][n].im != ERR_W'(ei)) begin
            ok = 0;
            if (shown < 8) begin
              $display("%s block %0d pol %0d lane %0d mode %0d fmt %0d: e %0d %0d exp %0d %0d",
                       name, b, p, n, mode, fmt, got_e[b][p][n].re, got_e[b][p][n].im, er, ei);
              shown++;
            end
          end
        end
      end
      if (ok != 0) passed++;
      else begin
        failed++;
        run_failed++;
      end
    end
    $display("%s: %0d block errors", name, run_failed);
  endtask

  // ===========================================================================
  // Test list
  // ===========================================================================
  initial begin
    void'($urandom(32'd7301));
    log_fd           = $fopen("err_log.txt", "w");
    ctl_if.state     = ACQ_TRACK;
    ctl_if.eq_run    = 1'b0;
    ctl_if.eq_init   = 1'b0;
    ctl_if.eq_kick   = KICK_NONE;
    ctl_if.err_mode  = ERR_CMA;
    ctl_if.foe_run   = 1'b0;
    ctl_if.frame_run = 1'b0;
    ctl_if.track     = 1'b0;
    ctl_if.nv        = '0;
    mode_count       = '{default: 0};
    rst_n            = 1'b0;
    if (LANE_RUNS) lane_runs();
    else block_runs();

    $display("symbols per mode: CMA %0d RDE %0d DD %0d", mode_count[0], mode_count[1],
             mode_count[2]);
    $fclose(log_fd);
    $display("TEST tb_err: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_err failed");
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
      lead = leads[k];
      run(0, 1, 2, 2, 1, 2, 40 + k, k % 2, $sformatf(
          "lane_qpsk_to_64qam_dd_%0d_%0d", lead[0], lead[1]));
      run(2, 1, 1, 1, 1, 1, 71, 1, $sformatf("lane_64qam_to_16qam_rde_%0d_%0d", lead[0], lead[1]));
      run(1, 1, 0, 0, 1, 0, 55, 0, $sformatf("lane_16qam_to_qpsk_cma_%0d_%0d", lead[0], lead[1]));
      run(0, 0, 0, 1, 0, 0, 90, 1, $sformatf("lane_qpsk_to_16qam_ctl_%0d_%0d", lead[0], lead[1]));
    end
  endtask

  task automatic block_runs();
    // Every mode and format forced by the register
    for (int fmt = 0; fmt < 3; fmt++) begin
      for (int mode = 0; mode < 3; mode++) begin
        run(fmt, 1, mode, fmt, 1, mode, BLOCKS + 1, mode % 2, $sformatf(
            "force_fmt%0d_mode%0d", fmt, mode));
      end
    end

    // Mode from the acquisition controller, changing every block
    for (int fmt = 0; fmt < 3; fmt++)
      run(fmt, 0, 0, fmt, 0, 0, BLOCKS + 1, 1, $sformatf("ctl_fmt%0d", fmt));

    // Committed changes of format, override and mode
    run(0, 0, 0, 1, 1, 1, 37, 1, "qpsk_ctl_to_16qam_rde");
    run(2, 1, 2, 0, 0, 0, 101, 0, "64qam_dd_to_qpsk_ctl");
    run(1, 1, 1, 2, 1, 2, 64, 1, "16qam_rde_to_64qam_dd");
    run(3, 1, 3, 3, 1, 3, BLOCKS + 1, 1, "format_3_mode_3");
  endtask

endmodule
