// =============================================================================
// tb_mimo_replay.sv : drives dl_mimo from a vector file, logs outputs
// =============================================================================

`timescale 1ns / 1ps

module tb_mimo_replay;
  import dl_pkg::*;

  logic clk = 0;
  logic rst_n;
  always #1.389 clk = ~clk;

  dl_blk_if in_if ();
  dl_coef_if coef_if ();
  dl_sym_if out_if ();
  dl_cfg_if cfg_if ();

  dl_mimo dut (
      .clk   (clk),
      .rst_n (rst_n),
      .in    (in_if.dst),
      .coef  (coef_if.mimo),
      .out   (out_if.src),
      .cfg_if(cfg_if.unit)
  );

  initial begin
    string dir, line;
    int fd, fo, code, step;
    logic [$bits(blk_sb_t)-1:0] sb;
    logic [$bits(smp_blk_t)-1:0] data;
    logic load;
    logic [15:0] tag;
    logic [$bits(taps_t)-1:0] taps;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/mimo_in.txt"}, "r");
    fo = $fopen({dir, "/mimo_rtl.txt"}, "w");
    cfg_if.cfg = '0;
    cfg_if.cfg.num_taps = 5'd8;
    cfg_if.pend = 0;
    cfg_if.smp_pend = 0;
    cfg_if.target = '0;
    in_if.step = 0;
    in_if.sb = '0;
    in_if.data = '0;
    out_if.step = 0;
    coef_if.load = 0;
    coef_if.tag = '0;
    coef_if.taps = '0;
    rst_n = 0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1;
    step = 0;
    while ($fgets(
        line, fd
    )) begin
      code = $sscanf(line, "S %h %h %h %h %h", sb, data, load, tag, taps);
      if (code != 5) continue;
      in_if.step = 1;
      out_if.step = 1;
      in_if.sb = sb;
      in_if.data = data;
      coef_if.load = load;
      coef_if.tag = tag;
      coef_if.taps = taps;
      @(posedge clk);
      #0.1;
      $fwrite(fo, "O %0d %h %h %h\n", step, out_if.sb.live, out_if.sb.seq, out_if.data);
      step++;
    end
    $fclose(fo);
    $finish;
  end
endmodule
