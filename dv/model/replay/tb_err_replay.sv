// =============================================================================
// tb_err_replay.sv : drives dl_err from a vector file, logs outputs
// =============================================================================

`timescale 1ns / 1ps

module tb_err_replay;
  import dl_pkg::*;

  logic clk = 0;
  logic rst_n;
  always #1.389 clk = ~clk;

  dl_cpr_if cpr_if ();
  dl_err_if err_if ();
  dl_cfg_if cfg_if ();
  dl_sfs_if sfs_if ();
  dl_ctl_if ctl_if ();

  dl_err dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cpr   (cpr_if.dst),
      .err   (err_if.src),
      .ctl   (ctl_if.sym),
      .cfg_if(cfg_if.unit),
      .sfs   (sfs_if.unit)
  );

  // No superframe start is published, so formats change at the target block
  initial sfs_if.start = '0;

  initial begin
    string dir, line;
    string steps[$];
    int fd, fo, code, step;
    int fmt, window, bps, radius, has_change, eq_run, mode, state, forced, forced_mode;
    logic [15:0] target;
    int fmt_c, window_c, bps_c;
    logic [  $bits(blk_sb_t)-1:0] sb;
    logic [ $bits(sym_blk_t)-1:0] r;
    logic [2*SYMBOLS*PHASE_W-1:0] theta;
    logic [  2*SYMBOLS*DEC_W-1:0] dec;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/err_in.txt"}, "r");
    fo = $fopen({dir, "/err_rtl.txt"}, "w");
    fmt = 0;
    radius = 512;
    forced = 0;
    forced_mode = 0;
    has_change = 0;

    // Configuration lines, then one line per step
    while ($fgets(
        line, fd
    )) begin
      code = $sscanf(line, "F %d %d %d %d %d %d", fmt, window, bps, radius, forced, forced_mode);
      if (code == 4 || code == 6) continue;
      if ($sscanf(line, "C %h %d %d %d", target, fmt_c, window_c, bps_c) == 4) begin
        has_change = 1;
        continue;
      end
      steps.push_back(line);
    end
    cfg_if.cfg = '0;
    cfg_if.cfg.fmt = fmt_e'(fmt);
    cfg_if.cfg.cma_radius = 12'(radius);
    cfg_if.cfg.err_force = 1'(forced);
    cfg_if.cfg.err_mode = err_mode_e'(forced_mode);
    cfg_if.pend = 0;
    cfg_if.smp_pend = 0;
    cfg_if.target = '0;
    ctl_if.state = ACQ_CMA;
    ctl_if.eq_run = 1;
    ctl_if.eq_init = 0;
    ctl_if.eq_kick = KICK_NONE;
    ctl_if.err_mode = ERR_CMA;
    ctl_if.foe_run = 0;
    ctl_if.frame_run = 0;
    ctl_if.track = 0;
    ctl_if.nv = 16'd1024;
    ctl_if.agc_run = 1;
    ctl_if.ted_run = 1;
    ctl_if.smp_pend = 0;
    ctl_if.smp_target = '0;
    cpr_if.step = 0;
    cpr_if.sb = '0;
    cpr_if.r = '0;
    cpr_if.dec = '0;
    cpr_if.theta = '0;
    cpr_if.jump = '0;
    cpr_if.ksb = '0;
    err_if.step = 0;
    rst_n = 0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1;
    if (has_change) begin
      cfg_if.cfg.fmt = fmt_e'(fmt_c);
      cfg_if.pend = 1;
      cfg_if.target = target;
    end
    step = 0;
    foreach (steps[k]) begin
      // Older files carry only sb, r and theta, or no state
      dec = '0;
      eq_run = 1;
      mode = 0;
      state = ACQ_CMA;
      code = $sscanf(steps[k], "S %h %h %h %h %d %d %d", sb, r, theta, dec, eq_run, mode, state);
      if (code != 3 && code != 6 && code != 7) continue;
      cpr_if.step = 1;
      err_if.step = 1;
      cpr_if.sb = sb;
      cpr_if.r = r;
      cpr_if.theta = theta;
      cpr_if.dec = dec;
      ctl_if.eq_run = 1'(eq_run);
      ctl_if.err_mode = err_mode_e'(mode);
      ctl_if.state = acq_e'(state);
      @(posedge clk);
      #0.1;
      $fwrite(fo, "O %0d %h %h %h\n", step, err_if.seq, err_if.valid, err_if.e);
      step++;
    end
    $fclose(fo);
    $finish;
  end
endmodule
