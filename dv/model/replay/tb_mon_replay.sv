// =============================================================================
// tb_mon_replay.sv : drives dl_mon from a per-cycle vector file
// =============================================================================

`timescale 1ns / 1ps

module tb_mon_replay;
  import dl_pkg::*;

  logic clk = 0;
  logic rst_n;
  logic irq;
  always #1.389 clk = ~clk;

  dl_frm_if frm_if ();
  dl_stat_if stat_if ();
  dl_ctl_if ctl_if ();
  dl_cfg_if cfg_if ();
  dl_mon_if regs_if ();
  dl_err_if err_if ();

  dl_mon dut (
      .clk(clk),
      .rst_n(rst_n),
      .dp_rst_n(rst_n),
      .frm(frm_if.dst),
      .err(err_if.dst),
      .stat(stat_if.mon),
      .ctl(ctl_if.mon),
      .cfg_if(cfg_if.unit),
      .regs(regs_if.mon),
      .irq(irq)
  );

  initial begin
    string dir, line;
    string cycles[$];
    int fd, fo, code, cyc;
    int fmt, thresh, has_change, fmt_c;
    int dwell[7];
    int timeout[7];
    logic [15:0] target;
    logic step, settled, lock, loss, valid, sf, err_valid, loaded;
    logic [15:0] perr;
    err_t [1:0][SYMBOLS-1:0] e;
    logic [$bits(blk_sb_t)-1:0] sb;
    logic [$bits(sym_blk_t)-1:0] r;
    logic [$bits(ksb_blk_t)-1:0] ksb;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/mon_in.txt"}, "r");
    fo = $fopen({dir, "/mon_rtl.txt"}, "w");
    fmt = 0;
    thresh = 32;
    dwell = '{64, 256, 1024, 0, 0, 0, 0};
    timeout = '{4096, 8192, 0, 0, 16384, 0, 0};
    has_change = 0;

    // Configuration lines, then one line per cycle
    while ($fgets(
        line, fd
    )) begin
      code = $sscanf(
          line,
          "F %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          fmt,
          thresh,
          dwell[0],
          dwell[1],
          dwell[2],
          dwell[3],
          dwell[4],
          dwell[5],
          dwell[6],
          timeout[0],
          timeout[1],
          timeout[2],
          timeout[3],
          timeout[4],
          timeout[5],
          timeout[6]
      );
      if (code == 16) continue;
      if ($sscanf(line, "K %h %d", target, fmt_c) == 2) begin
        has_change = 1;
        continue;
      end
      cycles.push_back(line);
    end
    cfg_if.cfg = '0;
    cfg_if.cfg.fmt = fmt_e'(fmt);
    cfg_if.cfg.ted_lock_thresh = 8'(thresh);
    cfg_if.cfg.nv_default = 16'h0400;
    cfg_if.cfg.rde_thresh = 9'd32;
    cfg_if.cfg.rde_window = 4'd8;
    cfg_if.cfg.da_bound = 16'd2048;
    for (int s = 0; s < 7; s++) begin
      cfg_if.cfg.dwell[s]   = 16'(dwell[s]);
      cfg_if.cfg.timeout[s] = 16'(timeout[s]);
    end
    cfg_if.pend = 0;
    cfg_if.smp_pend = 0;
    cfg_if.target = '0;
    stat_if.agc_gain = '0;
    stat_if.agc_settled = 0;
    stat_if.iq_gain_est = '0;
    stat_if.iq_phase_est = '0;
    stat_if.ted_clamp = 0;
    stat_if.ted_lock = '0;
    stat_if.eb_slip = 0;
    stat_if.eb_slip_syms = '0;
    stat_if.shift_done = 0;
    stat_if.cent_shift = 0;
    stat_if.sing_event = 0;
    stat_if.foe_clamp = 0;
    stat_if.foe_freq = '0;
    stat_if.foe_loaded = 0;
    stat_if.foe_perr = '0;
    stat_if.frame_lock = 0;
    stat_if.frame_hdr_seen = 0;
    stat_if.frame_hdr_miss = 0;
    stat_if.frame_loss = 0;
    stat_if.frame_swap = 0;
    stat_if.frame_rot = '0;
    stat_if.frame_offset = '0;
    stat_if.frame_cslip = 0;
    stat_if.sf_valid = 0;
    stat_if.sf_seq = '0;
    stat_if.fifo_drop = 0;
    stat_if.demap_step = 0;
    stat_if.demap_seq = '0;
    regs_if.status_clear = '0;
    regs_if.irq_mask = '0;
    regs_if.count_clear = 0;
    regs_if.snap_done = 0;
    regs_if.load_done = 0;
    regs_if.snap_cancel = 0;
    regs_if.load_cancel = 0;
    regs_if.commit_done = 0;
    regs_if.form_step = 0;
    regs_if.start_seq = '0;
    regs_if.start_cnt = '0;
    frm_if.step = 0;
    frm_if.sb = '0;
    frm_if.valid = 0;
    frm_if.sf_start = 0;
    frm_if.abort = 0;
    frm_if.r = '0;
    frm_if.dec = '0;
    frm_if.ksb = '0;
    err_if.step = 0;
    err_if.seq = '0;
    err_if.valid = 0;
    err_if.e = '0;
    rst_n = 0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1;
    if (has_change) begin
      cfg_if.cfg.fmt = fmt_e'(fmt_c);
      cfg_if.pend = 1;
      cfg_if.target = target;
    end
    cyc = 0;
    foreach (cycles[k]) begin
      code = $sscanf(
          cycles[k],
          "C %h %h %h %h %h %h %h %h %h %h %h %h %h",
          step,
          settled,
          lock,
          loss,
          sb,
          valid,
          sf,
          r,
          ksb,
          err_valid,
          e,
          loaded,
          perr
      );
      if (code != 13) continue;
      frm_if.step = step;
      frm_if.sb = sb;
      frm_if.valid = valid;
      frm_if.sf_start = sf;
      frm_if.r = r;
      frm_if.ksb = ksb;
      stat_if.agc_settled = settled;
      stat_if.frame_lock = lock;
      stat_if.frame_loss = loss;
      stat_if.sf_valid = lock;
      err_if.step = step;
      err_if.valid = err_valid;
      err_if.e = e;
      stat_if.foe_loaded = loaded;
      stat_if.foe_perr = perr;
      @(posedge clk);
      #0.1;
      if (step)
        $fwrite(
            fo,
            "M %0d %0d %0d %0d %h %0d %0d %h %0d\n",
            cyc,
            ctl_if.state,
            ctl_if.smp_pend,
            ctl_if.eq_init,
            ctl_if.smp_target,
            ctl_if.track,
            ctl_if.ted_run,
            ctl_if.nv,
            ctl_if.err_mode
        );
      cyc++;
    end
    $fclose(fo);
    $finish;
  end
endmodule
