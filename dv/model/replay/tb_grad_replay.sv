// =============================================================================
// tb_grad_replay.sv : drives dl_grad from a vector file, logs the bank
// =============================================================================

`timescale 1ns / 1ps

module tb_grad_replay;
  import dl_pkg::*;

  logic clk = 0;
  logic rst_n;
  always #1.389 clk = ~clk;

  dl_blk_if in_if ();
  dl_err_if err_if ();
  dl_coef_if coef_if ();
  dl_shift_if shift_if ();
  dl_tap_if tap_if ();
  dl_ctl_if ctl_if ();
  dl_stat_if stat_if ();
  dl_cfg_if cfg_if ();

  dl_grad dut (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (in_if.dst),
      .err   (err_if.dst),
      .coef  (coef_if.grad),
      .shift (shift_if.requester),
      .tap   (tap_if.eq),
      .ctl   (ctl_if.sym),
      .stat  (stat_if.grad),
      .cfg_if(cfg_if.unit)
  );

  initial begin
    string dir, line;
    int fd, fo, code, step;
    logic [$bits(blk_sb_t)-1:0] sb;
    logic [$bits(smp_blk_t)-1:0] data;
    logic [15:0] eseq;
    logic evalid, einit;
    logic [1:0] ekick;
    logic [$bits(err_t)*2*SYMBOLS-1:0] e;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/grad_in.txt"}, "r");
    fo = $fopen({dir, "/grad_rtl.txt"}, "w");
    cfg_if.cfg = '0;
    cfg_if.cfg.num_taps = 5'd8;
    cfg_if.cfg.num_samp = 6'd4;
    cfg_if.cfg.mu_shift = 5'd10;
    cfg_if.cfg.leak_shift = 5'd20;
    cfg_if.cfg.cma_radius = 12'd512;
    cfg_if.cfg.centroid_persist = 8'd16;
    cfg_if.cfg.centroid_thresh = 16'h1000;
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
    tap_if.snap_req = 0;
    tap_if.snap_target = '0;
    tap_if.load_req = 0;
    tap_if.load_target = '0;
    tap_if.load_taps = '0;
    shift_if.done = 0;
    shift_if.reject = 0;
    coef_if.active = '0;
    in_if.step = 0;
    in_if.sb = '0;
    in_if.data = '0;
    err_if.step = 0;
    err_if.seq = '0;
    err_if.valid = 0;
    err_if.e = '0;
    rst_n = 0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1;
    step = 0;
    while ($fgets(
        line, fd
    )) begin
      code = $sscanf(line, "S %h %h %h %h %h %h %h", sb, data, eseq, evalid, e, einit, ekick);
      if (code < 6) continue;
      if (code == 6) ekick = 2'd0;
      in_if.step = 1;
      err_if.step = 1;
      in_if.sb = sb;
      in_if.data = data;
      err_if.seq = eseq;
      err_if.valid = evalid;
      err_if.e = e;
      ctl_if.eq_init = einit;
      ctl_if.eq_kick = kick_e'(ekick);
      @(posedge clk);
      #0.1;
      $fwrite(fo, "O %0d %h %h %h\n", step, coef_if.load, coef_if.tag, coef_if.taps);
      step++;
    end
    $fclose(fo);
    $finish;
  end
endmodule
