// =============================================================================
// tb_cpr_replay.sv : drives dl_cpr from a vector file, logs outputs
// =============================================================================

`timescale 1ns / 1ps

module tb_cpr_replay;
  import dl_pkg::*;

  logic clk = 0;
  logic rst_n;
  always #1.389 clk = ~clk;

  dl_ksym_if in_if ();
  dl_cpr_if out_if ();
  dl_cfg_if cfg_if ();
  dl_sfs_if sfs_if ();
  dl_ctl_if ctl_if ();

  dl_cpr dut (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (in_if.dst),
      .out   (out_if.src),
      .cfg_if(cfg_if.unit),
      .sfs   (sfs_if.unit),
      .ctl   (ctl_if.sym)
  );

  // No superframe start is published, so formats change at the target block
  initial sfs_if.start = '0;

  initial begin
    string dir, line;
    string steps[$];
    int fd, fo, code, step;
    int fmt, window, bps, radius, has_change;
    logic [15:0] target;
    int fmt_c, window_c, bps_c;
    logic [ $bits(blk_sb_t)-1:0] sb;
    logic [$bits(sym_blk_t)-1:0] data;
    logic [$bits(ksb_blk_t)-1:0] ksb;
    logic [ SYMBOLS*PHASE_W-1:0] phase;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/cpr_in.txt"}, "r");
    fo = $fopen({dir, "/cpr_rtl.txt"}, "w");
    fmt = 0;
    window = 32;
    bps = 0;
    has_change = 0;

    // Configuration lines, then one line per step
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "F %d %d %d %d", fmt, window, bps, radius) == 4) continue;
      if ($sscanf(line, "C %h %d %d %d", target, fmt_c, window_c, bps_c) == 4) begin
        has_change = 1;
        continue;
      end
      steps.push_back(line);
    end
    cfg_if.cfg = '0;
    cfg_if.cfg.fmt = fmt_e'(fmt);
    cfg_if.cfg.cpr_window = 7'(window);
    cfg_if.cfg.cpr_bps = 1'(bps);
    cfg_if.pend = 0;
    cfg_if.smp_pend = 0;
    cfg_if.target = '0;
    ctl_if.state = ACQ_TRACK;
    ctl_if.eq_run = 1;
    ctl_if.eq_init = 0;
    ctl_if.eq_kick = KICK_NONE;
    ctl_if.err_mode = ERR_CMA;
    ctl_if.foe_run = 1;
    ctl_if.frame_run = 1;
    ctl_if.track = 1;
    ctl_if.nv = 16'd1024;
    ctl_if.agc_run = 1;
    ctl_if.ted_run = 1;
    ctl_if.smp_pend = 0;
    ctl_if.smp_target = '0;
    in_if.step = 0;
    in_if.sb = '0;
    in_if.data = '0;
    in_if.ksb = '0;
    in_if.foe_phase = '0;
    out_if.step = 0;
    rst_n = 0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1;
    if (has_change) begin
      cfg_if.cfg.fmt = fmt_e'(fmt_c);
      cfg_if.cfg.cpr_window = 7'(window_c);
      cfg_if.cfg.cpr_bps = 1'(bps_c);
      cfg_if.pend = 1;
      cfg_if.target = target;
    end
    step = 0;
    foreach (steps[k]) begin
      code = $sscanf(steps[k], "S %h %h %h %h", sb, data, ksb, phase);
      if (code != 4) continue;
      in_if.step = 1;
      out_if.step = 1;
      in_if.sb = sb;
      in_if.data = data;
      in_if.ksb = ksb;
      in_if.foe_phase = phase;
      @(posedge clk);
      #0.1;
      $fwrite(fo, "O %0d %h %h %h %h %h %h %h\n", step, out_if.sb.live, out_if.sb.seq, out_if.r,
              out_if.dec, out_if.theta, out_if.jump, out_if.ksb);
      step++;
    end
    $fclose(fo);
    $finish;
  end
endmodule
