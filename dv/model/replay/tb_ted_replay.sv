// =============================================================================
// tb_ted_replay.sv : drives dl_ted from a vector file, logs the NCO fields
// =============================================================================

`timescale 1ns / 1ps

module tb_ted_replay;
  import dl_pkg::*;

  logic clk = 0;
  logic rst_n;
  always #1.389 clk = ~clk;

  dl_itp_if itp_if ();
  dl_nco_if nco_if ();
  dl_form_if form_if ();
  dl_cfg_if cfg_if ();
  dl_ctl_if ctl_if ();
  dl_stat_if stat_if ();

  dl_ted dut (
      .clk(clk),
      .rst_n(rst_n),
      .itp(itp_if.dst),
      .nco(nco_if.src),
      .form(form_if.smp),
      .cfg_if(cfg_if.unit),
      .ctl(ctl_if.smp),
      .stat(stat_if.ted)
  );

  initial begin
    string dir, line;
    int fd, fo, code, step;
    logic [CNT_W-1:0] count;
    logic on_time;
    logic [$bits(itp_blk_t)-1:0] data;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/ted_in.txt"}, "r");
    fo = $fopen({dir, "/ted_rtl.txt"}, "w");
    cfg_if.cfg = '0;
    cfg_if.cfg.sps = 16'h8000;
    cfg_if.cfg.ted_kp_shift = 5'd8;
    cfg_if.cfg.ted_ki_shift = 5'd14;
    cfg_if.pend = 0;
    cfg_if.smp_pend = 0;
    cfg_if.target = '0;
    ctl_if.agc_run = 1;
    ctl_if.ted_run = 1;
    ctl_if.smp_pend = 0;
    ctl_if.smp_target = '0;
    form_if.start_cnt = '0;
    form_if.start_seq = '0;
    form_if.rel_seq = '0;
    form_if.rel_valid = 0;
    itp_if.step = 0;
    itp_if.count = '0;
    itp_if.on_time = 1;
    itp_if.data = '0;
    nco_if.step = 0;
    form_if.step = 0;
    rst_n = 0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1;
    step = 1;
    while ($fgets(
        line, fd
    )) begin
      code = $sscanf(line, "S %d %d %h", count, on_time, data);
      if (code != 3) continue;
      itp_if.step = 1;
      nco_if.step = 1;
      form_if.step = 1;
      itp_if.count = count;
      itp_if.on_time = on_time;
      itp_if.data = data;
      @(posedge clk);
      #0.1;
      $fwrite(fo, "N %0d %0d %0d %h %h %0d\n", step, nco_if.count, nco_if.on_time, nco_if.base,
              nco_if.mu, nco_if.lock);
      step++;
    end
    $fclose(fo);
    $finish;
  end
endmodule
