// =============================================================================
// tb_foe_replay.sv : drives dl_foe from a per-step vector file
// =============================================================================

`timescale 1ns / 1ps

module tb_foe_replay;
  import dl_pkg::*;

  logic clk = 0;
  logic rst_n;
  always #1.389 clk = ~clk;

  dl_sym_if in_if ();
  dl_ksym_if out_if ();
  dl_map_if map_if ();
  dl_pilot_if pilot_if ();
  dl_cfg_if cfg_if ();
  dl_ctl_if ctl_if ();
  dl_stat_if stat_if ();

  dl_foe dut (
      .clk(clk),
      .rst_n(rst_n),
      .in(in_if.dst),
      .out(out_if.src),
      .map(map_if.foe),
      .pilot(pilot_if.foe),
      .cfg_if(cfg_if.unit),
      .ctl(ctl_if.sym),
      .stat(stat_if.foe)
  );

  initial begin
    string dir, line;
    int fd, fo, code, step;
    logic [ $bits(blk_sb_t)-1:0] sb;
    logic [$bits(sym_blk_t)-1:0] data;
    logic run, mvalid;
    logic [15:0] mtarget;
    logic [1:0] hdr_sel;
    logic [2*POS_W-1:0] pos;
    logic [PILOT_BITS-1:0] bank;
    logic [31:0] frame_word;
    logic [1:0] fmt;
    logic [4:0] kp, ki;
    logic have_line;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/foe_in.txt"}, "r");
    fo = $fopen({dir, "/foe_rtl.txt"}, "w");
    code = $fgets(line, fd);
    code = $sscanf(line, "P %h %h", bank, frame_word);
    pilot_if.bank[0] = '0;
    pilot_if.bank[1] = bank;
    cfg_if.cfg = '0;
    cfg_if.cfg.pilot_period = frame_word[7:0];
    cfg_if.cfg.pilot_groups = frame_word[15:8];
    cfg_if.cfg.pilot_bank = 1;
    cfg_if.cfg.foe_kp_shift = 5'd10;
    cfg_if.cfg.foe_ki_shift = 5'd18;

    // An optional F line after P sets the format and the loop shifts
    have_line = 0;
    if ($fgets(line, fd)) begin
      if ($sscanf(line, "F %h %h %h", fmt, kp, ki) == 3) begin
        cfg_if.cfg.fmt = fmt_e'(fmt);
        cfg_if.cfg.foe_kp_shift = kp;
        cfg_if.cfg.foe_ki_shift = ki;
      end else have_line = 1;
    end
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
    in_if.step = 0;
    in_if.sb = '0;
    in_if.data = '0;
    out_if.step = 0;
    map_if.valid = 0;
    map_if.target = '0;
    map_if.hdr_sel = '0;
    map_if.pos = '0;
    rst_n = 0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1;
    step = 0;
    while (have_line || $fgets(
        line, fd
    )) begin
      have_line = 0;
      code = $sscanf(line, "S %h %h %h %h %h %h %h", sb, data, run, mvalid, mtarget, hdr_sel, pos);
      if (code != 7) continue;
      in_if.step = 1;
      out_if.step = 1;
      in_if.sb = sb;
      in_if.data = data;
      ctl_if.foe_run = run;
      map_if.valid = mvalid;
      map_if.target = mtarget;
      map_if.hdr_sel = hdr_sel;
      map_if.pos = pos;
      @(posedge clk);
      #0.1;
      $fwrite(fo, "O %0d %h %h %h %h %h\n", step, out_if.sb.live, out_if.sb.seq, out_if.data,
              out_if.ksb, out_if.foe_phase);
      step++;
    end
    $fclose(fo);
    $finish;
  end
endmodule
