// =============================================================================
// tb_demap_replay.sv : drives dl_demap from a vector file, logs beats
// =============================================================================

`timescale 1ns / 1ps

module tb_demap_replay;
  import dl_pkg::*;

  logic clk = 0;
  logic rst_n, dp_rst_n;
  always #1.389 clk = ~clk;

  dl_frm_if frm_if ();
  dl_cfg_if cfg_if ();
  dl_ctl_if ctl_if ();
  dl_stat_if stat_if ();

  logic                      m_valid;
  logic                      m_ready;
  logic [SYMBOLS*SLOT_W-1:0] m_data;
  logic [       SYMBOLS-1:0] m_keep;
  logic                      m_last;
  logic [       TUSER_W-1:0] m_user;

  dl_demap dut (
      .clk(clk),
      .rst_n(rst_n),
      .dp_rst_n(dp_rst_n),
      .in(frm_if.dst),
      .cfg_if(cfg_if.unit),
      .ctl(ctl_if.sym),
      .stat(stat_if.demap),
      .m_axis_tvalid(m_valid),
      .m_axis_tready(m_ready),
      .m_axis_tdata(m_data),
      .m_axis_tkeep(m_keep),
      .m_axis_tlast(m_last),
      .m_axis_tuser(m_user)
  );

  initial begin
    string dir, line;
    int fd, fo, code;
    logic [$bits(blk_sb_t)-1:0] sb;
    logic valid, sf, ab, track;
    logic [$bits(sym_blk_t)-1:0] r;
    logic [2*SYMBOLS*DEC_W-1:0] dec;
    logic [$bits(ksb_blk_t)-1:0] ksb;
    logic [15:0] nv;
    logic pend;
    logic [15:0] target;
    int fmt;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/demap_in.txt"}, "r");
    fo = $fopen({dir, "/beats.txt"}, "w");
    cfg_if.cfg = '0;
    if ($fgets(line, fd) && $sscanf(line, "F %d", fmt) == 1) cfg_if.cfg.fmt = fmt_e'(fmt);
    cfg_if.pend = 0;
    cfg_if.smp_pend = 0;
    cfg_if.target = '0;
    ctl_if.state = ACQ_TRACK;
    ctl_if.agc_run = 1;
    ctl_if.ted_run = 1;
    ctl_if.smp_pend = 0;
    ctl_if.smp_target = '0;
    ctl_if.eq_run = 1;
    ctl_if.eq_init = 0;
    ctl_if.eq_kick = KICK_NONE;
    ctl_if.err_mode = ERR_CMA;
    ctl_if.foe_run = 1;
    ctl_if.frame_run = 1;
    ctl_if.track = 0;
    ctl_if.nv = 16'd1024;
    frm_if.step = 0;
    frm_if.sb = '0;
    frm_if.valid = 0;
    frm_if.sf_start = 0;
    frm_if.abort = 0;
    frm_if.r = '0;
    frm_if.dec = '0;
    frm_if.ksb = '0;
    m_ready = 1;
    rst_n = 0;
    dp_rst_n = 0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1;
    dp_rst_n = 1;
    while ($fgets(
        line, fd
    )) begin
      code = $sscanf(
          line,
          "S %h %h %h %h %h %h %h %h %h %h %h %d",
          sb,
          valid,
          sf,
          ab,
          r,
          dec,
          ksb,
          track,
          nv,
          pend,
          target,
          fmt
      );
      if (code != 12) begin
        $display("tb_demap_replay: unparsed line: %s", line);
        $finish;
      end
      frm_if.step = 1;
      frm_if.sb = sb;
      frm_if.valid = valid;
      frm_if.sf_start = sf;
      frm_if.abort = ab;
      frm_if.r = r;
      frm_if.dec = dec;
      frm_if.ksb = ksb;
      ctl_if.track = track;
      ctl_if.nv = nv;
      cfg_if.pend = pend;
      cfg_if.target = target;
      cfg_if.cfg.fmt = fmt_e'(fmt);
      @(posedge clk);
      if (m_valid && m_ready) $fwrite(fo, "%h %h %0d %h\n", m_data, m_keep, m_last, m_user);
      #0.1;
    end
    frm_if.step = 0;
    repeat (64) begin
      @(posedge clk);
      if (m_valid && m_ready) $fwrite(fo, "%h %h %0d %h\n", m_data, m_keep, m_last, m_user);
    end
    $fclose(fo);
    $finish;
  end
endmodule
