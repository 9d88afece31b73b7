// =============================================================================
// tb_ing_replay.sv : drives dl_ingress from input words, logs its output
// =============================================================================

`timescale 1ns / 1ps

module tb_ing_replay;
  import dl_pkg::*;

  logic clk = 0;
  logic rst_n;
  always #1.389 clk = ~clk;

  logic                 in_valid;
  logic [IN_DATA_W-1:0] in_data;
  logic                 smp_step;

  dl_smp_if smp_if ();
  dl_form_if form_if ();
  dl_cfg_if cfg_if ();
  dl_ctl_if ctl_if ();
  dl_stat_if stat_if ();

  assign smp_if.step  = smp_step;
  assign form_if.step = smp_step;

  dl_ingress u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_data(in_data),
      .out(smp_if.src),
      .form(form_if.smp),
      .cfg_if(cfg_if.unit),
      .ctl(ctl_if.smp),
      .stat(stat_if.ingress)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) smp_step <= 1'b0;
    else smp_step <= in_valid;
  end

  initial begin
    string dir, line, kind;
    int fd, fo, code, c;
    logic [IN_DATA_W-1:0] word;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/input.txt"}, "r");
    fo = $fopen({dir, "/ing_rtl.txt"}, "w");
    cfg_if.cfg = '0;
    cfg_if.cfg.dc_en = 1;
    cfg_if.cfg.dc_shift = 4'd10;
    cfg_if.cfg.iq_en = 1;
    cfg_if.cfg.iq_shift = 4'd10;
    cfg_if.cfg.agc_target = 16'h1000;
    cfg_if.cfg.agc_shift = 4'd6;
    cfg_if.cfg.sps = 16'h8000;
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
    stat_if.sf_valid = 0;
    stat_if.sf_seq = '0;
    in_valid = 0;
    in_data = '0;
    rst_n = 0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1;
    c = 0;
    while ($fgets(
        line, fd
    )) begin
      code = $sscanf(line, "%s", kind);
      if (kind == "I") begin
        code = $sscanf(line, "I %h", word);
        in_valid = 1;
        in_data = word;
      end else if (kind == "G") in_valid = 0;
      else continue;
      @(posedge clk);
      #0.1;
      if (smp_step)
        $fwrite(
            fo,
            "S %h %0d %h %0d\n",
            smp_if.data,
            smp_if.cfg_mark,
            smp_if.agc_gain,
            stat_if.agc_settled
        );
      c++;
    end
    $fclose(fo);
    $finish;
  end
endmodule
