// =============================================================================
// tb_frame_replay.sv : drives dl_frame from a per-cycle vector file
// =============================================================================

`timescale 1ns / 1ps

module tb_frame_replay;
  import dl_pkg::*;

  logic clk = 0;
  logic rst_n;
  always #1.389 clk = ~clk;

  dl_ksym_if search_if ();
  dl_cpr_if in_if ();
  dl_frm_if out_if ();
  dl_map_if map_if ();
  dl_pilot_if pilot_if ();
  dl_shift_if shift_if ();
  dl_cfg_if cfg_if ();
  dl_sfs_if sfs_if ();
  dl_ctl_if ctl_if ();
  dl_stat_if stat_if ();

  dl_frame dut (
      .clk(clk),
      .rst_n(rst_n),
      .search(search_if.dst),
      .in(in_if.dst),
      .out(out_if.src),
      .map(map_if.frame),
      .pilot(pilot_if.frame),
      .shift(shift_if.requester),
      .cfg_if(cfg_if.unit),
      .sfs   (sfs_if.frame),
      .ctl(ctl_if.sym),
      .stat(stat_if.frame)
  );

  initial begin
    string dir, line;
    int fd, fo, code, cyc;
    logic step, run, done, rej;
    logic [$bits(blk_sb_t)-1:0] ssb, isb;
    logic [$bits(sym_blk_t)-1:0] sdata, r;
    logic [2*SYMBOLS*DEC_W-1:0] dec;
    logic [$bits(ksb_blk_t)-1:0] ksb;
    logic [1:0][SYMBOLS-1:0] jump;
    logic [PILOT_BITS-1:0] bank;
    logic [31:0] frame_word;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/frame_in.txt"}, "r");
    fo = $fopen({dir, "/frame_rtl.txt"}, "w");
    code = $fgets(line, fd);
    code = $sscanf(line, "P %h %h", bank, frame_word);
    pilot_if.bank[0] = '0;
    pilot_if.bank[1] = bank;
    pilot_if.foe_bank = 1;
    cfg_if.cfg = '0;
    cfg_if.cfg.pilot_period = frame_word[7:0];
    cfg_if.cfg.pilot_groups = frame_word[15:8];
    cfg_if.cfg.miss_limit = frame_word[19:16];
    cfg_if.cfg.hdr_thresh = frame_word[30:24];
    cfg_if.cfg.pilot_bank = 1;
    cfg_if.pend = 0;
    cfg_if.smp_pend = 0;
    cfg_if.target = '0;
    ctl_if.state = ACQ_FRAME;
    ctl_if.agc_run = 1;
    ctl_if.ted_run = 1;
    ctl_if.smp_pend = 0;
    ctl_if.smp_target = '0;
    ctl_if.eq_run = 1;
    ctl_if.eq_init = 0;
    ctl_if.eq_kick = KICK_NONE;
    ctl_if.err_mode = ERR_CMA;
    ctl_if.foe_run = 0;
    ctl_if.frame_run = 0;
    ctl_if.track = 0;
    ctl_if.nv = 16'd1024;
    search_if.step = 0;
    search_if.sb = '0;
    search_if.data = '0;
    search_if.ksb = '0;
    search_if.foe_phase = '0;
    in_if.step = 0;
    in_if.sb = '0;
    in_if.r = '0;
    in_if.dec = '0;
    in_if.theta = '0;
    in_if.jump = '0;
    in_if.ksb = '0;
    out_if.step = 0;
    shift_if.done = 0;
    shift_if.reject = 0;
    rst_n = 0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1;
    cyc = 0;
    while ($fgets(
        line, fd
    )) begin
      code = $sscanf(
          line,
          "C %h %h %h %h %h %h %h %h %h %h %h",
          step,
          run,
          done,
          rej,
          ssb,
          sdata,
          isb,
          r,
          dec,
          ksb,
          jump
      );
      if (code != 11) continue;
      search_if.step = step;
      in_if.step = step;
      out_if.step = step;
      ctl_if.frame_run = run;
      shift_if.done = done;
      shift_if.reject = rej;
      if (step) begin
        search_if.sb = ssb;
        search_if.data = sdata;
        in_if.sb = isb;
        in_if.r = r;
        in_if.dec = dec;
        in_if.ksb = ksb;
        in_if.jump = jump;
      end
      @(posedge clk);
      #0.1;
      if (shift_if.req) $fwrite(fo, "Q %0d %h %0d\n", cyc, shift_if.target, shift_if.dir);
      if (stat_if.frame_cslip != '0) $fwrite(fo, "P %0d %h\n", cyc, stat_if.frame_cslip);
      if (step)
        $fwrite(
            fo,
            "O %0d %h %0d %0d %0d %h %h %h\n",
            cyc,
            out_if.sb.seq,
            out_if.valid,
            out_if.sf_start,
            out_if.abort,
            out_if.r,
            out_if.dec,
            out_if.ksb
        );
      cyc++;
    end
    $fclose(fo);
    $finish;
  end
endmodule
