// =============================================================================
// tb_smp_replay.sv : sample domain (ingress, ted, interp) from input words
// =============================================================================

`timescale 1ns / 1ps

module tb_smp_replay;
  import dl_pkg::*;

  logic clk = 0;
  logic rst_n;
  always #1.389 clk = ~clk;

  logic                 in_valid;
  logic [IN_DATA_W-1:0] in_data;
  logic                 rel_next;
  logic                 smp_step;
  logic                 sym_step;

  dl_smp_if smp_if ();
  dl_nco_if nco_if ();
  dl_itp_if itp_if ();
  dl_form_if form_if ();
  dl_blk_if blk_if ();
  dl_shift_if shift_frame ();
  dl_shift_if shift_eq ();
  dl_cfg_if cfg_if ();
  dl_ctl_if ctl_if ();
  dl_stat_if stat_if ();

  assign smp_if.step  = smp_step;
  assign nco_if.step  = smp_step;
  assign itp_if.step  = smp_step;
  assign form_if.step = smp_step;
  assign blk_if.step  = sym_step;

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
  dl_ted u_ted (
      .clk(clk),
      .rst_n(rst_n),
      .itp(itp_if.dst),
      .nco(nco_if.src),
      .form(form_if.smp),
      .cfg_if(cfg_if.unit),
      .ctl(ctl_if.smp),
      .stat(stat_if.ted)
  );
  dl_interp u_interp (
      .clk(clk),
      .rst_n(rst_n),
      .in(smp_if.dst),
      .nco(nco_if.dst),
      .itp(itp_if.src),
      .out(blk_if.src),
      .rel_next(rel_next),
      .shift_frame(shift_frame.gbx),
      .shift_eq(shift_eq.gbx),
      .form(form_if.gbx),
      .cfg_if(cfg_if.unit),
      .stat(stat_if.interp)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      smp_step <= 1'b0;
      sym_step <= 1'b0;
    end else begin
      smp_step <= in_valid;
      sym_step <= rel_next;
    end
  end

  initial begin
    string dir, line, kind;
    int fd, fo, code, c;
    logic [IN_DATA_W-1:0] word;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/input.txt"}, "r");
    fo = $fopen({dir, "/smp_rtl.txt"}, "w");
    cfg_if.cfg = '0;
    cfg_if.cfg.dc_en = 1;
    cfg_if.cfg.dc_shift = 4'd10;
    cfg_if.cfg.iq_en = 1;
    cfg_if.cfg.iq_shift = 4'd10;
    cfg_if.cfg.agc_target = 16'h1000;
    cfg_if.cfg.agc_shift = 4'd6;
    cfg_if.cfg.sps = 16'h8000;
    cfg_if.cfg.ted_kp_shift = 5'd8;
    cfg_if.cfg.ted_ki_shift = 5'd14;
    cfg_if.pend = 0;
    cfg_if.smp_pend = 0;
    cfg_if.target = '0;
    ctl_if.state = ACQ_TIMING;
    ctl_if.agc_run = 1;
    ctl_if.ted_run = 1;
    ctl_if.smp_pend = 0;
    ctl_if.smp_target = '0;
    ctl_if.eq_run = 0;
    ctl_if.eq_init = 0;
    ctl_if.eq_kick = KICK_NONE;
    ctl_if.err_mode = ERR_CMA;
    ctl_if.foe_run = 0;
    ctl_if.frame_run = 0;
    ctl_if.track = 0;
    ctl_if.nv = 16'd1024;
    shift_frame.req = 0;
    shift_frame.target = '0;
    shift_frame.dir = SHIFT_NONE;
    shift_eq.req = 0;
    shift_eq.target = '0;
    shift_eq.dir = SHIFT_NONE;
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
      end else if (kind == "G") begin
        in_valid = 0;
      end else continue;
      @(posedge clk);
      #0.1;
      if (sym_step) $fwrite(fo, "B %0d %h %h\n", c, blk_if.sb, blk_if.data);
      c++;
    end
    $fclose(fo);
    $finish;
  end
endmodule
